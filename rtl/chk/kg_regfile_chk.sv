// Register file checker

module kg_regfile_chk
  import kg_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        awvalid,
    input logic                        awready,
    input logic      [AXIL_ADDR_W-1:0] awaddr,
    input logic                        wready,
    input logic                        arvalid,
    input logic                        arready,
    input logic      [AXIL_ADDR_W-1:0] araddr,
    input logic                        bvalid,
    input logic                        bready,
    input logic      [            1:0] bresp,
    input logic                        rvalid,
    input logic                        rready,
    input logic      [AXIL_DATA_W-1:0] rdata,
    input logic      [            1:0] rresp,
    input logic                        cmd_valid,
    input logic                        cmd_ready,
    input host_cmd_t                   cmd_data,
    input logic                        commit_busy,
    input logic                        commit_refuse,
    input logic                        write_commit,
    input logic      [    NUM_IRQ-1:0] irq_status,
    input logic      [    NUM_IRQ-1:0] irq_events,
    input logic      [    NUM_IRQ-1:0] irq_clear,
    input logic                        job_valid,
    input logic                        job_ready,
    input logic                        event_pop,
    input logic                        counter_clear,
    input logic                        steer_write,
    input logic                        time_mark_ack
);

  // Hold responses until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && bvalid && !bready |=> bvalid && $stable(bresp));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));

  // Refuse transfers in reset and answer nothing after it
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |=> !awready && !wready && !arready && !bvalid && !rvalid && !cmd_valid);

  // A commit is refused only while one is pending
  a_refuse_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit_refuse |-> write_commit && commit_busy);

  // No event is lost
  a_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && 1'b1 |=> (($past(irq_events) & ~irq_status) == '0));

  // A pushed job is taken at once, because the manager never holds off a push
  a_job_taken :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_ready);

  a_job_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |=> !job_valid);

  // Strobes last one cycle
  a_strobe_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_pop || counter_clear || steer_write || time_mark_ack |=>
      !event_pop && !counter_clear && !steer_write && !time_mark_ack);

  c_refuse :
  cover property (@(posedge clk) disable iff (!rst_n) commit_refuse);

  // Meet the register races of the interface
  c_read_write_one_register :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && arready && awvalid && awready &&
      araddr[AXIL_ADDR_W-1:2] == awaddr[AXIL_ADDR_W-1:2]);

  c_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) (irq_clear & irq_events) != '0);

  c_pop_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) event_pop && irq_events[IRQ_MGR_EVENT]);

endmodule
