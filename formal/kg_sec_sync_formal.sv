// Secondary-code synchronizer progress proof harness

module kg_sec_sync_formal
  import kg_pkg::*;
  import kg_csr_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 2,
    parameter  int FEED_GAP    = 6,
    parameter  int DRAIN_BOUND = 7,
    localparam int GAP_W       = $clog2(FEED_GAP + 1),
    localparam int DRAIN_W     = $clog2(DRAIN_BOUND + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               request_valid,
    input sync_req_t                          request_data,
    input logic                               result_ready,
    input logic             [CODE_WORD_W-1:0] sec_rdata,
    input logic                               sec_ready,
    input loop_global_cfg_t                   cfg
);

  kg_stream_if #(.T(sync_req_t)) requests ();
  kg_stream_if #(.T(sync_result_t)) results ();
  kg_sec_rd_if sec_rd ();

  logic               started = 1'b0;
  logic               ready_seen;
  logic [  GAP_W-1:0] feed_wait;
  logic [DRAIN_W-1:0] drain_wait;

  assign requests.valid = request_valid;
  assign requests.data  = request_data;
  assign results.ready  = result_ready;
  assign sec_rd.rdata   = sec_rdata;
  assign sec_rd.ready   = sec_ready;

  kg_sec_sync #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .requests(requests),
      .results (results),
      .sec_rd  (sec_rd),
      .cfg     (cfg)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Keep the store ready once filled and the codes within the code length, as the loop engine does
  always_ff @(posedge clk) begin
    if (!rst_n) ready_seen <= 1'b0;
    else if (sec_ready) ready_seen <= 1'b1;
  end

  always_comb begin
    if (rst_n && ready_seen) assume (sec_ready);
    if (request_valid) begin
      assume (request_data.sec_code.p <= SECONDARY_P_W'(SECONDARY_N));
      assume (request_data.sec_code.w < SECONDARY_W_W'(SECONDARY_N));
    end
  end

  // Count cycles of a search without a chip fed, and cycles of the drain
  // The states are named by value (idle 0, run 3, drain 4), as the front end cannot reach the
  // synchronizer's state names from here.
  always_ff @(posedge clk) begin
    if (!rst_n || u_sync.state != 3'd3 || u_sync.feed) feed_wait <= '0;
    else if (feed_wait != '1) feed_wait <= feed_wait + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || u_sync.state != 3'd4) drain_wait <= '0;
    else if (drain_wait != '1) drain_wait <= drain_wait + 1'b1;
  end

  // Check that the queue head is taken as soon as the unit is idle, that a search feeds a chip
  // every FEED_GAP cycles and that the drain ends within DRAIN_BOUND cycles
  always_comb begin
    if (started && rst_n) begin
      if (u_sync.state == 3'd0 && u_sync.queue_valid && sec_ready) begin
        a_pop_idle : assert (u_sync.queue_pop);
      end
      a_feed_gap : assert (feed_wait < GAP_W'(FEED_GAP));
      a_drain_bound : assert (drain_wait < DRAIN_W'(DRAIN_BOUND));
    end
  end

endmodule
