// Code fetch pick progress proof harness

module kg_code_fetch_pick_formal
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    parameter  bit CHECK_WAIT = 1'b1,
    parameter  bit CHECK_GAP  = 1'b0,
    parameter  int GRANT_WAIT = 7,
    parameter  int PICK_GAP   = 7,
    localparam int PICK_WIDTH = 6 * CHANNELS_PER_LANE,
    localparam int PICK_W     = $clog2(PICK_WIDTH),
    localparam int WAIT_W     = PICK_W + 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              rd_gnt,
    input logic                              rd_rvalid,
    input logic            [CODE_WORD_W-1:0] rd_data,
    input logic                              store_ready,
    input logic                              load_valid,
    input slot_t                             load_slot,
    input logic            [ CHIP_IDX_W-1:0] load_chip,
    input logic            [  SEC_IDX_W-1:0] load_sec_idx,
    input primary_code_t                     load_data_code,
    input primary_code_t                     load_pilot_code,
    input secondary_code_t                   load_sec_code,
    input logic                              look_valid,
    input slot_t                             look_slot,
    input logic            [ CHIP_IDX_W-1:0] look_chip,
    input logic            [  SEC_IDX_W-1:0] look_sec_idx
);

  logic                          rd_req;
  code_store_e                   rd_store;
  logic        [CODE_ADDR_W-1:0] rd_addr;
  logic                          load_ready;
  logic                          chip_valid;
  logic        [            2:0] data_chips;
  logic        [            2:0] pilot_chips;
  logic                          sec_chip;
  logic                          chips_ok;
  logic                          started = 1'b0;
  logic        [     PICK_W-1:0] watch;
  logic                          fire;
  logic                          picked;
  logic                          starved;
  logic                          filling;
  logic                          normal;
  logic        [     WAIT_W-1:0] starved_wait;
  logic        [     WAIT_W-1:0] fill_wait;
  logic        [     WAIT_W-1:0] normal_wait;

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
      .load_slot      (load_slot),
      .load_chip      (load_chip),
      .load_sec_idx   (load_sec_idx),
      .load_data_code (load_data_code),
      .load_pilot_code(load_pilot_code),
      .load_sec_code  (load_sec_code),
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

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Keep the requests nested as the fetch unit forms them
  // The proof script cuts the three request vectors and the stage's free flag loose, so every
  // pattern of requests and stalls is tried. A starved stream is filling, and a filling one needy.
  always_comb begin
    assume ((u_fetch.fill_starved & ~u_fetch.fill_needy) == '0);
    assume ((u_fetch.fill_needy & ~u_fetch.needy) == '0);
  end

  // Follow one requester chosen by the solver
  always_ff @(posedge clk) watch <= watch;

  always_comb begin
    assume (int'(watch) < PICK_WIDTH);
  end

  assign fire    = u_fetch.pick_fire;
  assign picked  = fire && u_fetch.pick_index == watch;
  assign starved = u_fetch.fill_starved[watch];
  assign filling = u_fetch.fill_needy[watch] && !starved;
  assign normal  = u_fetch.needy[watch] && !u_fetch.fill_needy[watch];

  // Count the picks that pass over the followed requester in its own class
  // A starved request counts every pick. A filling one counts fill picks since the last
  // starved pick, since a starved pick may move the shared pointer past it. A normal one
  // counts normal picks, which fill picks do not disturb.
  always_ff @(posedge clk) begin
    if (!rst_n || !starved || picked) starved_wait <= '0;
    else if (fire) starved_wait <= starved_wait + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !filling || picked || (fire && u_fetch.starved_found)) fill_wait <= '0;
    else if (fire) fill_wait <= fill_wait + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !normal || picked) normal_wait <= '0;
    else if (fire && !u_fetch.pick_fill) normal_wait <= normal_wait + 1'b1;
  end

  // Check that a requester waits fewer picks of its class than there are requesters
  always_comb begin
    if (CHECK_WAIT && started && rst_n) begin
      a_starved_wait : assert (int'(starved_wait) < PICK_WIDTH);
      a_fill_wait : assert (int'(fill_wait) < PICK_WIDTH);
      a_normal_wait : assert (int'(normal_wait) < PICK_WIDTH);
    end
  end

  // Grant a held read request within GRANT_WAIT cycles, as the store's round robin does
  localparam int GAP_W = $clog2(GRANT_WAIT + PICK_GAP + 1);

  logic [GAP_W-1:0] grant_wait;
  logic [GAP_W-1:0] pick_gap;

  always_ff @(posedge clk) begin
    if (!rst_n || !rd_req || rd_gnt) grant_wait <= '0;
    else if (grant_wait != '1) grant_wait <= grant_wait + 1'b1;
  end

  always_comb begin
    if (CHECK_GAP && rst_n && rd_req && int'(grant_wait) == GRANT_WAIT - 1) assume (rd_gnt);
  end

  // Count the cycles since the last pick while any stream asks
  always_ff @(posedge clk) begin
    if (!rst_n || fire || u_fetch.needy == '0) pick_gap <= '0;
    else if (pick_gap != '1) pick_gap <= pick_gap + 1'b1;
  end

  // Check that a pick comes within PICK_GAP cycles while any stream asks
  always_comb begin
    if (CHECK_GAP && started && rst_n) begin
      a_pick_gap : assert (int'(pick_gap) < PICK_GAP);
    end
  end

endmodule
