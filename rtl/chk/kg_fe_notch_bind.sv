// Notch checker binds

bind kg_fe_notch kg_fe_notch_chk u_notch_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .section_in_valid (section_in_valid),
    .section_in_held  (section_in_held),
    .section_notching (section_notching),
    .section_out_valid(section_out_valid),
    .section_out_x    (section_out_x),
    .section_z        (section_z),
    .y_clipped        (y_clipped),
    .bound_reject     (bound_reject),
    .engaged          (engaged),
    .settings         (settings),
    .out_valid        (out_valid),
    .out_sample       (out_sample),
    .out_notching     (out_notching),
    .in_sample        (in_sample),
    .requant_clipped  (requant_clipped)
);

bind kg_fe_notch_engage kg_fe_notch_engage_chk u_engage_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .magnitude_valid(magnitude_valid),
    .magnitude      (magnitude),
    .mode           (mode),
    .on_threshold   (on_threshold),
    .off_threshold  (off_threshold),
    .hold           (hold),
    .engaged        (engaged)
);

bind kg_sample_front kg_fe_notch_event_chk u_notch_event_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (notch.valid),
    .ready     (notch.ready),
    .event_data(notch.event_data)
);

bind kg_fe_notch_section kg_fe_notch_section_chk #(
    .HALF_PLANE(HALF_PLANE)
) u_section_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .z0_i        (z0_i),
    .z0_q        (z0_q),
    .z_adapt     (z_adapt),
    .bound_reject(bound_reject)
);
