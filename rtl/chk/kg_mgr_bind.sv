// Channel manager checker binds

bind kg_chan_mgr kg_mgr_chk u_mgr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .host_valid     (host_cmds.valid),
    .host_ready     (host_cmds.ready),
    .loss_ready     (loss_events.ready),
    .active         (active),
    .allocated      (allocated),
    .reacq_pending  (reacq_pending),
    .reacq_search   (reacq_search),
    .release_pending(release_pending),
    .job_valid      (acq_jobs.valid),
    .job_ready      (acq_jobs.ready),
    .job_data       (acq_jobs.data),
    .host_job_ready (host_jobs.ready),
    .result_ready   (acq_results.ready),
    .loss_current   (loss_current),
    .loss_channel   (loss_event.channel),
    .decide_new_gen (cmd.decide_new_gen),
    .decide_channel (decide_channel),
    .reacq_pick     (reacq_pick),
    .reacq_channel  (reacq_channel),
    .reacq_eligible (reacq_eligible),
    .reacq_wait     (reacq_wait),
    .retry_count    (retry_count),
    .retries        (reacq_cfg.retries),
    .predict_bounce (predict_bounce),
    .search_done    (search_done),
    .search_channel (search_channel),
    .result_release (result_release),
    .window_changed (window_changed),
    .notch_valid    (notch.valid),
    .notch_ready    (notch.ready),
    .notch_data     (notch.event_data),
    .event_valid    (status.event_valid),
    .event_head     (status.event_head)
);

bind kg_mgr_cmd kg_mgr_cmd_chk #(
    .MAX_IN_FLIGHT(MAX_IN_FLIGHT)
) u_cmd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_valid       (lane_cmd.valid),
    .lane_ready       (lane_cmd.ready),
    .lane_gen         (lane_cmd.gen),
    .lane_apply_sample(lane_cmd.apply_sample),
    .lane_payload     (lane_cmd.payload),
    .loop_valid       (loop_cmds.valid),
    .loop_ready       (loop_cmds.ready),
    .loop_data        (loop_cmds.data),
    .pipe_count       (pipe_count),
    .s1_valid         (s2_valid),
    .side_push_ready  (side_push_ready),
    .side_pop_valid   (side_pop_valid),
    .handoff_out_valid(handoff_out_valid),
    .lane_push        (lane_push),
    .lane_push_ready  (lane_push_ready),
    .loop_push        (loop_push),
    .loop_push_ready  (loop_push_ready),
    .sample_n         (slot.sample_n),
    .booking_load     (booking_load),
    .booking_busy     (s0_valid || s1_valid)
);

bind kg_timing kg_mgr_timing_chk u_timing_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pps_enable       (pps_cfg.enable),
    .pps_polarity     (pps_cfg.polarity),
    .pps_width        (pps_cfg.width),
    .pps_out          (pps_out),
    .pps_event        (pps_event),
    .time_mark_event  (time_mark_event),
    .time_mark_pending(time_mark_status.pending),
    .time_mark_overrun(time_mark_status.overrun)
);
