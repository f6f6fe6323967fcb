// Legendre stores and read port

module kg_codegen
  import kg_pkg::*;
#(
    parameter int NUM_CLIENTS = 1
) (
    input  logic                clk,
    input  logic                rst_n,
           kg_code_rd_if.server code_rd,
           kg_code_rd_if.server acq_rd,
           kg_sec_rd_if.server  sec_rd,
    output logic                ready
);

  // The acquisition replica is the last client of the round robin
  localparam int ALL_CLIENTS = NUM_CLIENTS + 1;
  localparam int ACQ_CLIENT = NUM_CLIENTS;
  localparam int CLIENT_W = $clog2(ALL_CLIENTS);
  localparam int PRIMARY_ADDR_W = $clog2(PRIMARY_WORDS);
  localparam int SECONDARY_ADDR_W = $clog2(SECONDARY_WORDS);
  localparam int BIT_W = 5;

  logic [ALL_CLIENTS-1:0] client_req;
  code_store_e [ALL_CLIENTS-1:0] client_store;
  logic [ALL_CLIENTS-1:0][CODE_ADDR_W-1:0] client_addr;
  logic [ALL_CLIENTS-1:0] client_gnt;
  logic [ALL_CLIENTS-1:0] client_rvalid;
  logic [CODE_WORD_W-1:0] read_data;

  logic primary_read;
  logic primary_write;
  logic primary_clear;
  logic [PRIMARY_ADDR_W-1:0] primary_fill_addr;
  logic [BIT_W-1:0] primary_bit;
  logic primary_done;
  logic secondary_read;
  logic secondary_write;
  logic secondary_clear;
  logic [SECONDARY_ADDR_W-1:0] secondary_fill_addr;
  logic [BIT_W-1:0] secondary_bit;
  logic secondary_done;

  logic pick_found;
  logic [CLIENT_W-1:0] pick_index;
  logic [CLIENT_W-1:0] pointer;
  logic grant;
  code_store_e grant_store;
  logic [CODE_ADDR_W-1:0] grant_addr;

  logic ram_en;
  logic ram_we;
  logic [PRIMARY_ADDR_W-1:0] ram_addr;
  logic [CODE_WORD_W-1:0] ram_wdata;
  logic [CODE_WORD_W-1:0] ram_rdata;

  logic [CODE_WORD_W-1:0] secondary_words[SECONDARY_WORDS];
  logic [SECONDARY_ADDR_W-1:0] secondary_read_addr;
  logic secondary_read_en;
  logic [CODE_WORD_W-1:0] secondary_word;
  logic sync_read;
  logic [SEC_STORE_ADDR_W-1:0] sync_addr;
  logic [CODE_WORD_W-1:0] sync_word;

  logic issue_valid;
  code_store_e issue_store;
  logic [ALL_CLIENTS-1:0] issue_client;

  // Plain views of the ports
  assign client_req = {acq_rd.req, code_rd.req};
  assign client_store = {acq_rd.store, code_rd.store};
  assign client_addr = {acq_rd.addr, code_rd.addr};
  assign code_rd.gnt = client_gnt[NUM_CLIENTS-1:0];
  assign code_rd.rvalid = client_rvalid[NUM_CLIENTS-1:0];
  assign code_rd.rdata = read_data;
  assign code_rd.ready = ready;
  assign acq_rd.gnt = client_gnt[ACQ_CLIENT];
  assign acq_rd.rvalid = client_rvalid[ACQ_CLIENT];
  assign acq_rd.rdata = read_data;
  assign acq_rd.ready = ready;
  assign sync_read = sec_rd.en;
  assign sync_addr = sec_rd.addr;
  assign sec_rd.rdata = sync_word;
  assign sec_rd.ready = ready;

  // Fill sequencers
  kg_codegen_fill #(
      .N    (PRIMARY_N),
      .WORDS(PRIMARY_WORDS)
  ) u_primary_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .mem_read (primary_read),
      .mem_write(primary_write),
      .mem_clear(primary_clear),
      .mem_addr (primary_fill_addr),
      .mem_bit  (primary_bit),
      .done     (primary_done)
  );

  kg_codegen_fill #(
      .N    (SECONDARY_N),
      .WORDS(SECONDARY_WORDS)
  ) u_secondary_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .mem_read (secondary_read),
      .mem_write(secondary_write),
      .mem_clear(secondary_clear),
      .mem_addr (secondary_fill_addr),
      .mem_bit  (secondary_bit),
      .done     (secondary_done)
  );

  assign ready = primary_done && secondary_done;

  // Arbitrate clients
  kg_codegen_rr_pick #(
      .WIDTH(ALL_CLIENTS)
  ) u_pick (
      .request(client_req),
      .pointer(pointer),
      .found  (pick_found),
      .index  (pick_index)
  );

  assign grant = ready && pick_found;
  always_comb begin
    grant_store = STORE_PRIMARY;
    grant_addr  = '0;
    client_gnt  = '0;
    for (int client = 0; client < ALL_CLIENTS; client++) begin
      if (pick_index == CLIENT_W'(client)) begin
        grant_store        = client_store[client];
        grant_addr         = client_addr[client];
        client_gnt[client] = grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (grant) begin
      pointer <= (pick_index == CLIENT_W'(ALL_CLIENTS - 1)) ? '0 : pick_index + 1'b1;
    end
  end

  // Primary store
  always_comb begin
    if (ready) begin
      ram_en   = grant && (grant_store == STORE_PRIMARY);
      ram_we   = 1'b0;
      ram_addr = PRIMARY_ADDR_W'(grant_addr);
    end else begin
      ram_en   = primary_read || primary_write;
      ram_we   = primary_write;
      ram_addr = primary_fill_addr;
    end
  end

  assign ram_wdata = primary_clear ? '0 : (ram_rdata | (CODE_WORD_W'(1) << primary_bit));

  kg_ram_1p #(
      .WIDTH(CODE_WORD_W),
      .DEPTH(PRIMARY_WORDS)
  ) u_primary_store (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Secondary store
  assign secondary_read_addr = ready ? SECONDARY_ADDR_W'(grant_addr) : secondary_fill_addr;
  assign secondary_read_en   = ready ? (grant && (grant_store == STORE_SECONDARY)) : secondary_read;

  always_ff @(posedge clk) begin
    if (secondary_read_en) begin
      secondary_word <= (secondary_read_addr < SECONDARY_ADDR_W'(SECONDARY_WORDS)) ?
          secondary_words[secondary_read_addr] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (secondary_write) begin
      secondary_words[secondary_fill_addr] <= secondary_clear ? '0 :
          (secondary_word | (CODE_WORD_W'(1) << secondary_bit));
    end
  end

  // Serve the synchronizer from its own read mux on the flops
  always_ff @(posedge clk) begin
    if (sync_read) begin
      sync_word <= (sync_addr < SEC_STORE_ADDR_W'(SECONDARY_WORDS)) ?
          secondary_words[SECONDARY_ADDR_W'(sync_addr)] : '0;
    end
  end

  // Return words two cycles after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid   <= 1'b0;
      issue_client  <= '0;
      client_rvalid <= '0;
    end else begin
      issue_valid   <= grant;
      issue_client  <= client_gnt;
      client_rvalid <= issue_client;
    end
  end

  always_ff @(posedge clk) begin
    issue_store <= grant_store;
    if (issue_valid) read_data <= (issue_store == STORE_SECONDARY) ? secondary_word : ram_rdata;
  end

endmodule
