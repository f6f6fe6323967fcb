// Code generator read port checker

module kg_codegen_chk
  import kg_pkg::*;
#(
    parameter int NUM_CLIENTS = 1
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                ready,
    input logic        [     NUM_CLIENTS-1:0]                  client_req,
    input code_store_e [     NUM_CLIENTS-1:0]                  client_store,
    input logic        [     NUM_CLIENTS-1:0][CODE_ADDR_W-1:0] client_addr,
    input logic        [     NUM_CLIENTS-1:0]                  client_gnt,
    input logic        [     NUM_CLIENTS-1:0]                  client_rvalid,
    input logic                                                sync_read,
    input logic        [SEC_STORE_ADDR_W-1:0]                  sync_addr
);

  localparam int WAIT_W = $clog2(NUM_CLIENTS + 2);

  logic [NUM_CLIENTS-1:0] gnt_d1;
  logic [NUM_CLIENTS-1:0] gnt_d2;
  logic [WAIT_W-1:0] wait_count[NUM_CLIENTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gnt_d1 <= '0;
      gnt_d2 <= '0;
    end else begin
      gnt_d1 <= client_gnt;
      gnt_d2 <= gnt_d1;
    end
  end

  // Nothing is granted before the stores are filled
  a_no_grant_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> client_gnt == '0);

  // One grant per cycle, only to a requester
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_gnt));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (client_gnt & ~client_req) == '0);

  // Words return two cycles after the grant
  a_return_latency :
  assert property (@(posedge clk) disable iff (!rst_n) client_rvalid == gnt_d2);

  // Filled stores stay filled until reset
  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ready |=> ready);

  // The synchronizer reads only filled words of the secondary store
  a_sync_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sync_read |-> ready);

  a_sync_address_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_read |-> sync_addr < SEC_STORE_ADDR_W'(SECONDARY_WORDS));

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client

    // Count cycles a request waits while the port is ready
    always_ff @(posedge clk) begin
      if (!rst_n || !client_req[client] || client_gnt[client] || !ready) wait_count[client] <= '0;
      else wait_count[client] <= wait_count[client] + 1'b1;
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_count[client] < WAIT_W'(NUM_CLIENTS));

    // A client holds its request until the grant
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && client_req[client] && !client_gnt[client] |=> client_req[client] &&
        $stable(
        client_store[client]
    ) && $stable(
        client_addr[client]
    ));

    a_address_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_req[client] |-> client_addr[client] < ((client_store[client] == STORE_PRIMARY) ?
        CODE_ADDR_W'(PRIMARY_WORDS) : CODE_ADDR_W'(SECONDARY_WORDS)));
  end

endmodule
