// Legendre stores, fill time, ready gating and read port arbitration

if (1) begin : codegen_store
  bit selected = kg_tb_test_pkg::picked("codegen_store");

  localparam string TEST = "codegen_store";
  localparam int NUM_CLIENTS = 3;
  localparam int FILL_CYCLES = 10563;
  localparam int WATCHDOG = 100_000;

  logic clk = 1'b0;
  logic rst_n;
  logic ready;
  int cycle;
  int edges_since_reset;
  int pointer_model;
  int reads_done[NUM_CLIENTS];
  int reads_wanted;
  bit reads_enabled;

  // Clients 0 and 1 are lanes and client 2 is the acquisition replica
  localparam int NUM_LANE_CLIENTS = NUM_CLIENTS - 1;

  kg_code_rd_if #(.NUM_CLIENTS(NUM_LANE_CLIENTS)) code_rd ();
  kg_code_rd_if #(.NUM_CLIENTS(1)) acq_rd ();
  kg_sec_rd_if sec_rd ();

  logic [NUM_CLIENTS-1:0] all_req;
  code_store_e [NUM_CLIENTS-1:0] all_store;
  logic [NUM_CLIENTS-1:0][CODE_ADDR_W-1:0] all_addr;
  logic [NUM_CLIENTS-1:0] all_gnt;
  logic [NUM_CLIENTS-1:0] all_rvalid;
  logic sync_en;
  logic [SEC_STORE_ADDR_W-1:0] sync_addr;
  int sync_reads;
  int client_reads[NUM_CLIENTS];
  logic [CODE_WORD_W-1:0] lane_rdata;
  logic [CODE_WORD_W-1:0] replica_rdata;

  assign code_rd.req = all_req[NUM_LANE_CLIENTS-1:0];
  assign code_rd.store = all_store[NUM_LANE_CLIENTS-1:0];
  assign code_rd.addr = all_addr[NUM_LANE_CLIENTS-1:0];
  assign acq_rd.req[0] = all_req[NUM_CLIENTS-1];
  assign acq_rd.store[0] = all_store[NUM_CLIENTS-1];
  assign acq_rd.addr[0] = all_addr[NUM_CLIENTS-1];
  assign all_gnt = {acq_rd.gnt, code_rd.gnt};
  assign all_rvalid = {acq_rd.rvalid, code_rd.rvalid};
  assign sec_rd.en = sync_en;
  assign sec_rd.addr = sync_addr;

  // Read words through plain signals, which a function in this scope can see
  assign lane_rdata = code_rd.rdata;
  assign replica_rdata = acq_rd.rdata;

  function automatic logic [CODE_WORD_W-1:0] client_rdata(int client);
    return (client == NUM_CLIENTS - 1) ? replica_rdata : lane_rdata;
  endfunction

  kg_codegen #(
      .NUM_CLIENTS(NUM_LANE_CLIENTS)
  ) u_codegen (
      .clk    (clk),
      .rst_n  (rst_n),
      .code_rd(code_rd),
      .acq_rd (acq_rd),
      .sec_rd (sec_rd),
      .ready  (ready)
  );

  function automatic logic [CODE_WORD_W-1:0] store_word(code_store_e store, int addr);
    logic [CODE_WORD_W-1:0] word;
    int k;
    word = '0;
    for (int b = 0; b < CODE_WORD_W; b++) begin
      k = addr * CODE_WORD_W + b;
      if (store == STORE_PRIMARY) word[b] = (k < REF_PRIMARY_N) ? primary_legendre[k] : 1'b0;
      else word[b] = (k < REF_SECONDARY_N) ? secondary_legendre[k] : 1'b0;
    end
    return word;
  endfunction

  function automatic void fail(string message);
    checks_failed++;
    $error("%s: %s", TEST, message);
  endfunction

  initial begin
    clk = 1'b0;
    if (selected) forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", TEST, cycle);
  end

  // Count edges with reset released
  always @(posedge clk) begin
    if (!rst_n) edges_since_reset <= 0;
    else edges_since_reset <= edges_since_reset + 1;
  end

  // Sample the handshake before the edge updates anything
  logic [NUM_CLIENTS-1:0] gnt_seen;

  always @(posedge clk) begin
    int expected;
    expected = -1;
    if (rst_n && ready) begin
      for (int i = 0; i < NUM_CLIENTS; i++) begin
        int client;
        client = (pointer_model + i) % NUM_CLIENTS;
        if (expected < 0 && all_req[client]) expected = client;
      end
    end
    for (int client = 0; client < NUM_CLIENTS && cycle > 0; client++) begin
      if (all_gnt[client] !== (expected == client)) begin
        fail($sformatf("cycle %0d: gnt %b, expected client %0d", cycle, all_gnt, expected));
        break;
      end
    end
    gnt_seen = all_gnt;
    if (!rst_n) pointer_model = 0;
    else if (expected >= 0) pointer_model = (expected + 1) % NUM_CLIENTS;
  end

  // Readiness rises exactly at the end of the fill
  always @(negedge clk) begin
    if (rst_n && ready && edges_since_reset < FILL_CYCLES) begin
      fail($sformatf("ready after %0d edges", edges_since_reset));
    end
    if (rst_n && edges_since_reset == FILL_CYCLES) begin
      if (!ready) fail("ready low at the end of the fill");
      else begin
        checks_passed++;
        $display("%s: ready after %0d edges at cycle %0d", TEST, edges_since_reset, cycle);
      end
    end
  end

  // Clients
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    typedef struct {
      int due;
      code_store_e store;
      int addr;
    } pending_t;

    pending_t pending[$];
    int next_read;
    logic req;
    code_store_e store;
    logic [CODE_ADDR_W-1:0] addr;

    assign all_req[client]   = req;
    assign all_store[client] = store;
    assign all_addr[client]  = addr;

    // Client 0 walks the primary store, client 1 the secondary then primary, client 2 picks at random
    function automatic void choose(int index, output code_store_e store_choice, output int addr_choice);
      case (client)
        0: begin
          store_choice = STORE_PRIMARY;
          addr_choice  = index % PRIMARY_WORDS;
        end
        1: begin
          if (index % 434 < SECONDARY_WORDS) begin
            store_choice = STORE_SECONDARY;
            addr_choice  = index % 434;
          end else begin
            store_choice = STORE_PRIMARY;
            addr_choice  = PRIMARY_WORDS - 1 - (index % 434 - SECONDARY_WORDS);
          end
        end
        default: begin
          store_choice = (next_random() % 2 == 1) ? STORE_SECONDARY : STORE_PRIMARY;
          addr_choice  = random_range(0, ((store_choice == STORE_PRIMARY) ? PRIMARY_WORDS : SECONDARY_WORDS) - 1);
        end
      endcase
    endfunction

    initial begin
      req = 1'b0;
      store = STORE_PRIMARY;
      addr = '0;
      next_read = 0;
    end

    always @(negedge clk) begin
      pending_t item;
      code_store_e store_choice;
      int addr_choice;

      // Check returns
      if (!rst_n) pending.delete();
      if (!rst_n) begin
        if (all_rvalid[client] && cycle > 1) fail($sformatf("client %0d: rvalid in reset", client));
      end else if (all_rvalid[client]) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          fail($sformatf("client %0d: unexpected rvalid at cycle %0d", client, cycle));
        end else begin
          item = pending.pop_front();
          if (client_rdata(client) !== store_word(item.store, item.addr)) begin
            fail($sformatf(
                 "client %0d: store %0d word %0d read %h, expected %h",
                 client,
                 item.store,
                 item.addr,
                 client_rdata(client),
                 store_word(
                     item.store, item.addr
                 )
                 ));
          end else begin
            checks_passed++;
            reads_done[client]++;
          end
        end
      end else if (pending.size() > 0 && pending[0].due <= cycle) begin
        fail($sformatf("client %0d: missing rvalid at cycle %0d", client, cycle));
        void'(pending.pop_front());
      end

      // Hold until granted, then present the next request
      if (req && gnt_seen[client]) begin
        item.due   = cycle + 1;
        item.store = store;
        item.addr  = int'(addr);
        pending.push_back(item);
        next_read++;
        req = 1'b0;
      end
      if (!req && reads_enabled && next_read < reads_wanted && (client != 2 || next_random() % 4 != 0)) begin
        choose(next_read, store_choice, addr_choice);
        req   = 1'b1;
        store = store_choice;
        addr  = CODE_ADDR_W'(addr_choice);
      end
      if (!rst_n) next_read = 0;
      client_reads[client] = next_read;
    end
  end

  // Read the secondary store through the synchronizer port on random cycles
  initial if (selected) begin
    sync_en = 1'b0;
    sync_addr = '0;
    sync_reads = 0;
  end

  always @(negedge clk) begin
    if (rst_n && sync_en) begin
      if (sec_rd.rdata !== store_word(STORE_SECONDARY, int'(sync_addr))) begin
        fail($sformatf("synchronizer word %0d read %h", sync_addr, sec_rd.rdata));
      end else begin
        checks_passed++;
        sync_reads++;
      end
    end
    sync_en = rst_n && sec_rd.ready && (next_random() % 3 != 0);
    sync_addr = SEC_STORE_ADDR_W'(random_range(0, SECONDARY_WORDS - 1));
  end

  task automatic read_everything();
    for (int client = 0; client < NUM_CLIENTS; client++) reads_done[client] = 0;
    reads_wanted = 2 * PRIMARY_WORDS + 2 * SECONDARY_WORDS;
    wait (client_reads[0] == reads_wanted && client_reads[1] == reads_wanted &&
          client_reads[2] == reads_wanted);
    repeat (4) @(negedge clk);
    $display("%s: %0d, %0d and %0d words read at cycle %0d", TEST, reads_done[0], reads_done[1], reads_done[2], cycle);
    if (reads_done[0] != reads_wanted || reads_done[1] != reads_wanted || reads_done[2] != reads_wanted) begin
      fail("reads missing");
    end
  endtask

  initial if (selected) begin
    int cut;
    setup(TEST);
    cycle = 0;
    rst_n = 1'b0;
    reads_enabled = 1'b1;
    reads_wanted = 2 * PRIMARY_WORDS + 2 * SECONDARY_WORDS;

    // Requests wait during the whole fill
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("%s: fill with requests pending", TEST);
    wait (ready);
    read_everything();

    // Reset in the middle of the fill, then fill again
    for (int round = 0; round < 2; round++) begin
      reads_enabled = 1'b0;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      cut   = (round == 0) ? random_range(400, 9000) : random_range(50, 300);
      $display("%s: reset again after %0d cycles of fill", TEST, cut);
      repeat (cut) @(negedge clk);
      if (ready) fail("ready during the fill");
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      if (ready) fail("ready during reset");
      reads_enabled = 1'b1;
      rst_n = 1'b1;
      wait (ready);
      read_everything();
    end

    $display("%s: %0d synchronizer words read", TEST, sync_reads);
    if (sync_reads == 0) fail("no synchronizer read");
    $display("%s: %0d passed, %0d failed", TEST, checks_passed, checks_failed);
    $finish;
  end
end
