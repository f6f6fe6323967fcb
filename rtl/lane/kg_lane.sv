// Correlator lane

module kg_lane
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
#(
    parameter int LANE_INDEX = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            slot_start,
    input  sample_n_t                       slot_sample_n,
    input  cplx_sample_t [NUM_ANTENNAS-1:0] slot_sample,
    output logic                            rd_req,
    output code_store_e                     rd_store,
    output logic         [ CODE_ADDR_W-1:0] rd_addr,
    input  logic                            rd_gnt,
    input  logic                            rd_rvalid,
    input  logic         [ CODE_WORD_W-1:0] rd_data,
    input  logic                            store_ready,
    input  logic                            cmd_valid,
    input  slot_t                           cmd_slot,
    input  gen_t                            cmd_gen,
    input  sample_n_t                       cmd_apply_sample,
    input  lane_cmd_t                       cmd_payload,
    output logic                            cmd_ready,
    input  logic                            loop_valid,
    input  slot_t                           loop_slot,
    input  gen_t                            loop_gen,
    input  sample_n_t                       loop_apply_sample,
    input  loop_update_t                    loop_payload,
    output logic                            loop_ready,
    output logic                            event_valid,
    output dump_event_t                     event_data,
    output logic                            sample_done,
    input  logic                            dump_read_req,
    input  slot_t                           dump_read_slot,
    output dump_taps_t                      dump_read_taps,
    input  logic                            capture_arm,
    input  sample_n_t                       capture_epoch_sample,
    output logic                            capture_done,
    input  logic                            capture_read_req,
    input  slot_t                           capture_read_slot,
    output capture_t                        capture_read_data,
    output lane_status_t                    status,
    output logic                            late_event
);

  // Code fetch latency, from lookup to chips
  localparam int FETCH_LATENCY = 2;
  localparam int PRODUCT_W = 15;

  logic load_valid;
  logic load_ready;
  logic look_valid;
  slot_t look_slot;
  logic [CHIP_IDX_W-1:0] look_chip;
  logic [SEC_IDX_W-1:0] look_sec_idx;
  logic chip_valid;
  logic [2:0] data_chips;
  logic [2:0] pilot_chips;
  logic sec_chip;
  logic chips_ok;

  logic capture_we;
  slot_t capture_slot;
  capture_t capture_data;

  logic nco_valid;
  slot_t nco_slot;
  sample_n_t nco_sample_n;
  cplx_sample_t nco_sample;
  // The replica takes only the phase fields of the state
  /* verilator lint_off UNUSEDSIGNAL */
  nco_state_t nco_state;
  /* verilator lint_on UNUSEDSIGNAL */
  gen_t nco_gen;
  logic [ANTENNA_W-1:0] nco_antenna;
  logic [SPACING_W-1:0] nco_code_spacing;
  logic [SPACING_W-1:0] nco_subc_spacing;
  logic nco_active;
  logic nco_accumulate;
  logic nco_restart;
  logic nco_last;
  logic nco_epoch;
  logic [1:0] late_increment;
  logic stale_increment;

  logic product_valid;
  slot_t next_product_slot;
  slot_t product_slot;
  logic product_active;
  logic product_add;
  logic product_restart;
  logic product_last;
  logic signed [PRODUCT_W-1:0] product_i[NUM_TAPS];
  logic signed [PRODUCT_W-1:0] product_q[NUM_TAPS];
  dump_event_t product_event;

  kg_late_fix_if late_fix ();

  // Channel NCOs
  kg_lane_nco u_nco (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_start          (slot_start),
      .slot_sample_n       (slot_sample_n),
      .slot_sample         (slot_sample),
      .cmd_valid           (cmd_valid),
      .cmd_slot            (cmd_slot),
      .cmd_gen             (cmd_gen),
      .cmd_apply_sample    (cmd_apply_sample),
      .cmd_payload         (cmd_payload),
      .cmd_ready           (cmd_ready),
      .load_valid          (load_valid),
      .load_ready          (load_ready),
      .loop_valid          (loop_valid),
      .loop_slot           (loop_slot),
      .loop_gen            (loop_gen),
      .loop_apply_sample   (loop_apply_sample),
      .loop_payload        (loop_payload),
      .loop_ready          (loop_ready),
      .look_valid          (look_valid),
      .look_slot           (look_slot),
      .look_chip           (look_chip),
      .look_sec_idx        (look_sec_idx),
      .capture_arm         (capture_arm),
      .capture_epoch_sample(capture_epoch_sample),
      .capture_we          (capture_we),
      .capture_slot        (capture_slot),
      .capture_data        (capture_data),
      .capture_done        (capture_done),
      .out_valid           (nco_valid),
      .out_slot            (nco_slot),
      .out_sample_n        (nco_sample_n),
      .out_sample          (nco_sample),
      .out_nco             (nco_state),
      .out_gen             (nco_gen),
      .out_antenna         (nco_antenna),
      .out_code_spacing    (nco_code_spacing),
      .out_subc_spacing    (nco_subc_spacing),
      .out_active          (nco_active),
      .out_accumulate      (nco_accumulate),
      .out_restart         (nco_restart),
      .out_last            (nco_last),
      .out_epoch           (nco_epoch),
      .late_increment      (late_increment),
      .stale_increment     (stale_increment),
      .late_fix            (late_fix)
  );

  // Late-update correction
  kg_lane_late_fix u_late_fix (
      .clk     (clk),
      .late_fix(late_fix)
  );

  // Code chips
  kg_code_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_req         (rd_req),
      .rd_store       (rd_store),
      .rd_addr        (rd_addr),
      .rd_gnt         (rd_gnt),
      .rd_rvalid      (rd_rvalid),
      .rd_data        (rd_data),
      .store_ready    (store_ready),
      .load_valid     (load_valid),
      .load_slot      (cmd_slot),
      .load_chip      (cmd_payload.nco.chip_idx),
      .load_sec_idx   (cmd_payload.nco.sec_idx),
      .load_data_code (cmd_payload.data_code),
      .load_pilot_code(cmd_payload.pilot_code),
      .load_sec_code  (cmd_payload.sec_code),
      .load_ready     (load_ready),
      .look_valid     (look_valid),
      .look_slot      (look_slot),
      .look_chip      (look_chip),
      .look_sec_idx   (look_sec_idx),
      .chip_valid     (chip_valid),
      .data_chips     (data_chips),
      .pilot_chips    (pilot_chips),
      .sec_chip       (sec_chip),
      .chips_ok       (chips_ok)
  );

  // Replica and wipe
  kg_lane_replica #(
      .FETCH_LATENCY(FETCH_LATENCY)
  ) u_replica (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (nco_valid),
      .in_slot        (nco_slot),
      .in_sample_n    (nco_sample_n),
      .in_sample      (nco_sample),
      .in_carr_index  (nco_state.carr_phase[CARR_PHASE_W-1-:5]),
      .in_code_frac   (nco_state.code_frac),
      .in_subc_ofs    (nco_state.subc_ofs),
      .in_ms_idx      (nco_state.ms_idx),
      .in_sec_idx     (nco_state.sec_idx),
      .in_gen         (nco_gen),
      .in_antenna     (nco_antenna),
      .in_code_spacing(nco_code_spacing),
      .in_subc_spacing(nco_subc_spacing),
      .in_active      (nco_active),
      .in_accumulate  (nco_accumulate),
      .in_restart     (nco_restart),
      .in_last        (nco_last),
      .in_epoch       (nco_epoch),
      .chip_valid     (chip_valid),
      .data_chips     (data_chips),
      .pilot_chips    (pilot_chips),
      .sec_chip       (sec_chip),
      .chips_ok       (chips_ok),
      .next_slot      (next_product_slot),
      .out_valid      (product_valid),
      .out_slot       (product_slot),
      .out_active     (product_active),
      .out_add        (product_add),
      .out_restart    (product_restart),
      .out_last       (product_last),
      .out_i          (product_i),
      .out_q          (product_q),
      .out_event      (product_event)
  );

  // Accumulators and dump slots
  kg_lane_accum #(
      .PRODUCT_W(PRODUCT_W)
  ) u_accum (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane       (LANE_W'(LANE_INDEX)),
      .in_valid   (product_valid),
      .next_slot  (next_product_slot),
      .in_slot    (product_slot),
      .in_active  (product_active),
      .in_add     (product_add),
      .in_restart (product_restart),
      .in_last    (product_last),
      .in_i       (product_i),
      .in_q       (product_q),
      .in_event   (product_event),
      .event_valid(event_valid),
      .event_data (event_data),
      .sample_done(sample_done),
      .read_req   (dump_read_req),
      .read_slot  (dump_read_slot),
      .read_taps  (dump_read_taps)
  );

  // Capture store
  kg_lane_capture u_capture (
      .clk         (clk),
      .write_enable(capture_we),
      .write_slot  (capture_slot),
      .write_data  (capture_data),
      .read_req    (capture_read_req),
      .read_slot   (capture_read_slot),
      .read_data   (capture_read_data)
  );

  // Count late and stale updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status     <= '0;
      late_event <= 1'b0;
    end else begin
      late_event <= (late_increment != '0);
      if (late_increment != '0) begin
        status.late_count <= ({1'b0, status.late_count} + (COUNT_W + 1)'(late_increment) > (COUNT_W + 1)'({COUNT_W{1'b1}}))
                           ? '1 : status.late_count + COUNT_W'(late_increment);
      end
      if (stale_increment && status.stale_count != '1) status.stale_count <= status.stale_count + 1'b1;
    end
  end

endmodule
