// Code fetch checker

module kg_codegen_fetch_chk
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          rd_req,
    input code_store_e                                   rd_store,
    input logic        [                CODE_ADDR_W-1:0] rd_addr,
    input logic                                          rd_gnt,
    input logic                                          rd_rvalid,
    input logic                                          store_ready,
    input logic                                          load_valid,
    input logic                                          load_ready,
    input slot_t                                         load_slot,
    input logic        [                 CHIP_IDX_W-1:0] load_chip,
    input logic        [                  SEC_IDX_W-1:0] load_sec_idx,
    input logic                                          look_valid,
    input slot_t                                         look_slot,
    input logic        [                 CHIP_IDX_W-1:0] look_chip,
    input logic        [                  SEC_IDX_W-1:0] look_sec_idx,
    input logic                                          chip_valid,
    input logic                                          chips_ok,
    input logic        [        6*CHANNELS_PER_LANE-1:0] needy,
    input logic        [        6*CHANNELS_PER_LANE-1:0] fill_needy,
    input logic        [        6*CHANNELS_PER_LANE-1:0] fill_starved,
    input logic                                          pick_fire,
    input logic                                          pick_fill,
    input logic                                          starved_found,
    input logic        [$clog2(6*CHANNELS_PER_LANE)-1:0] pick_index
);

  localparam int NUM_SLOTS = CHANNELS_PER_LANE;
  localparam int PICK_WIDTH = 6 * NUM_SLOTS;
  localparam int WAIT_W = $clog2(PICK_WIDTH) + 1;
  localparam int LOAD_WAIT = 144;
  localparam int AGE_W = 9;
  localparam int HISTORY = 7;

  logic [NUM_SLOTS-1:0] loaded;
  logic [NUM_SLOTS-1:0] tainted;
  logic [AGE_W-1:0] age[NUM_SLOTS];
  logic [AGE_W-1:0] gap[NUM_SLOTS];
  logic [CHIP_IDX_W-1:0] chip_now[NUM_SLOTS];
  logic [SEC_IDX_W-1:0] sec_now[NUM_SLOTS];
  logic [HISTORY-1:0] chip_history[NUM_SLOTS];
  logic [HISTORY-1:0] sec_history[NUM_SLOTS];
  logic chip_step;
  logic chip_hold;
  logic sec_step;
  logic legal;
  logic look_d1;
  logic look_d2;
  logic legal_d1;
  logic legal_d2;
  logic gnt_d1;
  logic gnt_d2;

  // Classify the lookup against the slot's last indices
  assign chip_step = look_chip == ((chip_now[look_slot] == CHIP_IDX_W'(PRIMARY_LEN - 1)) ? '0 :
      chip_now[look_slot] + 1'b1);
  assign chip_hold = look_chip == chip_now[look_slot];
  assign sec_step = look_sec_idx == ((sec_now[look_slot] == SEC_IDX_W'(SECONDARY_LEN - 1)) ? '0 :
      sec_now[look_slot] + 1'b1);
  assign legal = loaded[look_slot] && !tainted[look_slot] &&
      (int'(age[look_slot]) + 1 >= LOAD_WAIT) && (int'(gap[look_slot]) + 1 >= CYCLES_PER_SAMPLE) &&
      (chip_hold || (chip_step && chip_history[look_slot] == '0)) &&
      (!sec_step || sec_history[look_slot] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded  <= '0;
      tainted <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (age[slot] != '1) age[slot] <= age[slot] + 1'b1;
        if (gap[slot] != '1) gap[slot] <= gap[slot] + 1'b1;
      end
      if (look_valid && loaded[look_slot]) begin
        chip_now[look_slot] <= look_chip;
        sec_now[look_slot] <= look_sec_idx;
        gap[look_slot] <= '0;
        chip_history[look_slot] <= {chip_history[look_slot][HISTORY-2:0], chip_step};
        sec_history[look_slot] <= {sec_history[look_slot][HISTORY-2:0], sec_step};
        if (!chip_step && !chip_hold) tainted[look_slot] <= 1'b1;
      end
      if (load_valid && load_ready) begin
        loaded[load_slot] <= 1'b1;
        tainted[load_slot] <= 1'b0;
        age[load_slot] <= '0;
        gap[load_slot] <= '1;
        chip_now[load_slot] <= load_chip;
        sec_now[load_slot] <= load_sec_idx;
        chip_history[load_slot] <= '0;
        sec_history[load_slot] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_d1  <= 1'b0;
      look_d2  <= 1'b0;
      legal_d1 <= 1'b0;
      legal_d2 <= 1'b0;
      gnt_d1   <= 1'b0;
      gnt_d2   <= 1'b0;
    end else begin
      look_d1  <= look_valid;
      look_d2  <= look_d1;
      legal_d1 <= look_valid && legal;
      legal_d2 <= legal_d1;
      gnt_d1   <= rd_req && rd_gnt;
      gnt_d2   <= gnt_d1;
    end
  end

  // Every lookup is answered two cycles later
  a_fetch_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chip_valid == look_d2);

  // A lookup that keeps the rules always finds its chips
  a_chips_ok :
  assert property (@(posedge clk) disable iff (!rst_n) chip_valid && legal_d2 |-> chips_ok);

  // Store port handshake
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd_req && !rd_gnt |=> rd_req && $stable(
      rd_store
  ) && $stable(
      rd_addr
  ));

  a_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rvalid == gnt_d2);

  a_quiet_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !store_ready |-> !rd_req && !load_ready);

  // Keep the request classes nested
  a_pick_nested :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_starved & ~fill_needy) == '0 && (fill_needy & ~needy) == '0);

  // Pass over a requester fewer times than there are requesters in its class
  // A starved request counts every pick, a filling one the fill picks since the last starved
  // pick, and a normal one the normal picks, as proved by kg_code_fetch_pick_small.
  for (genvar requester = 0; requester < PICK_WIDTH; requester++) begin : g_wait
    logic picked;
    logic [WAIT_W-1:0] starved_wait;
    logic [WAIT_W-1:0] fill_wait;
    logic [WAIT_W-1:0] normal_wait;

    assign picked = pick_fire && int'(pick_index) == requester;

    always_ff @(posedge clk) begin
      if (!rst_n || !fill_starved[requester] || picked) starved_wait <= '0;
      else if (pick_fire) starved_wait <= starved_wait + 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !fill_needy[requester] || fill_starved[requester] || picked || (pick_fire && starved_found)) begin
        fill_wait <= '0;
      end else if (pick_fire) begin
        fill_wait <= fill_wait + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !needy[requester] || fill_needy[requester] || picked) normal_wait <= '0;
      else if (pick_fire && !pick_fill) normal_wait <= normal_wait + 1'b1;
    end

    a_pick_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(starved_wait) < PICK_WIDTH && int'(fill_wait) < PICK_WIDTH && int'(normal_wait) < PICK_WIDTH);
  end

  // Pick within the longest grant wait seen while any stream asks
  // The proofs show a pick within K cycles when every request is granted within K cycles, for K of
  // 1 to 7, so the checker takes the longest wait of the run so far as its K.
  logic [7:0] grant_wait;
  logic [7:0] grant_wait_max;
  logic [7:0] pick_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_wait     <= '0;
      grant_wait_max <= '0;
    end else begin
      if (!rd_req || rd_gnt) grant_wait <= '0;
      else if (grant_wait != '1) grant_wait <= grant_wait + 1'b1;
      if (rd_req && !rd_gnt && grant_wait + 1'b1 > grant_wait_max && grant_wait != '1) begin
        grant_wait_max <= grant_wait + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pick_fire || needy == '0) pick_gap <= '0;
    else if (pick_gap != '1) pick_gap <= pick_gap + 1'b1;
  end

  a_pick_gap :
  assert property (@(posedge clk) disable iff (!rst_n) pick_gap <= grant_wait_max);

endmodule
