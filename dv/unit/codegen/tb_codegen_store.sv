// Legendre stores, fill time, ready gating and read port arbitration

module tb_codegen_store;
  import kg_pkg::*;
  import tb_codegen_pkg::*;

  localparam string TEST = "codegen_store";
  localparam int NUM_CLIENTS = 3;
  localparam int FILL_CYCLES = 10563;
  localparam int WATCHDOG = 100_000;

  logic clk;
  logic rst_n;
  logic ready;
  int cycle;
  int edges_since_reset;
  int pointer_model;
  int reads_done[NUM_CLIENTS];
  int reads_wanted;
  bit reads_enabled;

  kg_code_rd_if #(.NUM_CLIENTS(NUM_CLIENTS)) code_rd ();

  // Testbench processes update their own state in order, with blocking assignments.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */
  // Random choices are drawn as integers and cut to the port width.
  /* verilator lint_off UNUSEDSIGNAL */

  kg_codegen #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_codegen (
      .clk    (clk),
      .rst_n  (rst_n),
      .code_rd(code_rd),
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
    forever #5 clk = ~clk;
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
        if (expected < 0 && code_rd.req[client]) expected = client;
      end
    end
    for (int client = 0; client < NUM_CLIENTS && cycle > 0; client++) begin
      if (code_rd.gnt[client] !== (expected == client)) begin
        fail($sformatf("cycle %0d: gnt %b, expected client %0d", cycle, code_rd.gnt, expected));
        break;
      end
    end
    gnt_seen = code_rd.gnt;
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

    assign code_rd.req[client]   = req;
    assign code_rd.store[client] = store;
    assign code_rd.addr[client]  = addr;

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
        if (code_rd.rvalid[client] && cycle > 1) fail($sformatf("client %0d: rvalid in reset", client));
      end else if (code_rd.rvalid[client]) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          fail($sformatf("client %0d: unexpected rvalid at cycle %0d", client, cycle));
        end else begin
          item = pending.pop_front();
          if (code_rd.rdata !== store_word(item.store, item.addr)) begin
            fail($sformatf(
                 "client %0d: store %0d word %0d read %h, expected %h",
                 client,
                 item.store,
                 item.addr,
                 code_rd.rdata,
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
    end
  end

  task automatic read_everything();
    for (int client = 0; client < NUM_CLIENTS; client++) reads_done[client] = 0;
    reads_wanted = 2 * PRIMARY_WORDS + 2 * SECONDARY_WORDS;
    wait (g_client[0].next_read == reads_wanted && g_client[1].next_read == reads_wanted &&
          g_client[2].next_read == reads_wanted);
    repeat (4) @(negedge clk);
    $display("%s: %0d, %0d and %0d words read at cycle %0d", TEST, reads_done[0], reads_done[1], reads_done[2], cycle);
    if (reads_done[0] != reads_wanted || reads_done[1] != reads_wanted || reads_done[2] != reads_wanted) begin
      fail("reads missing");
    end
  endtask

  initial begin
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

    $display("%s: %0d passed, %0d failed", TEST, checks_passed, checks_failed);
    $finish;
  end

endmodule
