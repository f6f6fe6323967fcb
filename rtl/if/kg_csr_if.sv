// Configuration and status bus

interface kg_csr_if;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;

  fe_cfg_t [NUM_ANTENNAS-1:0]    fe_cfg;
  fe_status_t [NUM_ANTENNAS-1:0] fe_status;
  notch_cfg_t [NUM_ANTENNAS-1:0] notch_cfg;
  notch_status_t [NUM_ANTENNAS-1:0] notch_status;
  time_status_t                  time_status;
  logic                          codegen_ready;
  lane_status_t [NUM_LANES-1:0]  lane_status;
  loop_global_cfg_t              loop_cfg;
  loop_status_t                  loop_status;
  mgr_status_t                   mgr_status;
  meas_cfg_t                     meas_cfg;
  meas_status_t                  meas_status;
  ring_cfg_t [NUM_RINGS-1:0]     ring_cfg;
  ring_status_t [NUM_RINGS-1:0]  ring_status;
  raw_cfg_t                      raw_cfg;
  raw_status_t                   raw_status;
  pps_cfg_t                      pps_cfg;
  pps_status_t                   pps_status;
  time_mark_status_t             time_mark_status;
  handoff_cfg_t                  handoff_cfg;
  reacq_cfg_t                    reacq_cfg;
  acq_cfg_t                      acq_cfg;
  acq_status_t                   acq_status;
  logic                          event_pop;
  logic [NUM_IRQ-1:0]            irq_event;

  modport regfile(
      output fe_cfg, notch_cfg, loop_cfg, meas_cfg, ring_cfg, raw_cfg, pps_cfg, handoff_cfg, reacq_cfg, acq_cfg,
      event_pop,
      input fe_status, notch_status, time_status, codegen_ready, lane_status, loop_status, mgr_status, meas_status,
      ring_status, raw_status, pps_status, time_mark_status, acq_status, irq_event);
  modport units(
      input fe_cfg, notch_cfg, loop_cfg, meas_cfg, ring_cfg, raw_cfg, pps_cfg, handoff_cfg, reacq_cfg, acq_cfg,
      event_pop,
      output fe_status, notch_status, time_status, codegen_ready, lane_status, loop_status, mgr_status, meas_status,
      ring_status, raw_status, pps_status, time_mark_status, acq_status, irq_event);
endinterface
