// Replica and synchronizer readers at full rate

module tb_codegen_side_clients
  import kg_pkg::*;
  import tb_codegen_pkg::*;
#(
    parameter string TEST_NAME  = "codegen",
    parameter bit    SYNC_READS = 1'b1
) (
    input logic                clk,
    input logic                rst_n,
          kg_code_rd_if.client acq_rd,
          kg_sec_rd_if.client  sec_rd
);

  // Testbench processes update their own state in order, with blocking assignments.
  /* verilator lint_off BLKSEQ */

  side_read_t acq_pending[$];
  side_read_t acq_next;
  logic acq_req;
  logic acq_granted;
  code_store_e acq_store;
  logic [CODE_ADDR_W-1:0] acq_addr;
  logic sync_en;
  logic [SEC_STORE_ADDR_W-1:0] sync_addr;
  int acq_words;
  int sync_words;
  int acq_lag[$];

  assign acq_rd.req[0] = acq_req;
  assign acq_rd.store[0] = acq_store;
  assign acq_rd.addr[0] = acq_addr;
  assign sec_rd.en = sync_en;
  assign sec_rd.addr = sync_addr;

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

  function automatic void pick(output code_store_e store, output logic [CODE_ADDR_W-1:0] addr);
    int words;
    store = (next_random() % 4 == 0) ? STORE_SECONDARY : STORE_PRIMARY;
    words = (store == STORE_PRIMARY) ? PRIMARY_WORDS : SECONDARY_WORDS;
    addr  = CODE_ADDR_W'(random_range(0, words - 1));
  endfunction

  initial begin
    acq_req = 1'b0;
    acq_store = STORE_PRIMARY;
    acq_addr = '0;
    sync_en = 1'b0;
    sync_addr = '0;
    acq_words = 0;
    sync_words = 0;
  end

  always @(posedge clk) acq_granted <= acq_req && acq_rd.gnt[0];

  // Work between edges, where grants and returned words are settled
  always @(negedge clk) begin
    side_read_t item;

    if (!rst_n) begin
      acq_pending.delete();
      acq_lag.delete();
      end else begin

      // Check replica returns two cycles after each grant, one after it is seen here
      foreach (acq_lag[i]) acq_lag[i]--;
      if (acq_rd.rvalid[0]) begin
        if (acq_lag.size() == 0 || acq_lag[0] != 0) begin
          checks_failed++;
          $error("%s: replica word returned out of turn", TEST_NAME);
        end else begin
          void'(acq_lag.pop_front());
          item = acq_pending.pop_front();
          if (acq_rd.rdata !== store_word(item.store, item.addr)) begin
            checks_failed++;
            $error("%s: replica read store %0d word %0d as %h", TEST_NAME, item.store, item.addr, acq_rd.rdata);
          end else begin
            checks_passed++;
            acq_words++;
          end
        end
      end
      if (acq_lag.size() > 0 && acq_lag[0] <= 0) begin
        checks_failed++;
        $error("%s: replica word missing", TEST_NAME);
        void'(acq_lag.pop_front());
        void'(acq_pending.pop_front());
      end

      // Check the synchronizer word one cycle after its read
      if (sync_en) begin
        if (sec_rd.rdata !== store_word(STORE_SECONDARY, int'(sync_addr))) begin
          checks_failed++;
          $error("%s: synchronizer read word %0d as %h", TEST_NAME, sync_addr, sec_rd.rdata);
        end else begin
          checks_passed++;
          sync_words++;
        end
      end

      // Track the grant that the last edge took
      if (acq_granted) begin
        item.store = acq_store;
        item.addr  = int'(acq_addr);
        acq_pending.push_back(item);
        acq_lag.push_back(1);
      end
    end

    // Request every cycle once the stores are filled
    if (rst_n && acq_rd.ready) begin
      if (!acq_req || acq_granted) pick(acq_store, acq_addr);
      acq_req = 1'b1;
      sync_en = SYNC_READS;
      sync_addr = SEC_STORE_ADDR_W'(random_range(0, SECONDARY_WORDS - 1));
    end else begin
      acq_req = 1'b0;
      sync_en = 1'b0;
    end
  end

  function automatic void report();
    $display("%s: replica read %0d words, synchronizer read %0d words", TEST_NAME, acq_words, sync_words);
    if (acq_words == 0 || (SYNC_READS && sync_words == 0)) begin
      checks_failed++;
      $error("%s: a side reader was never served", TEST_NAME);
    end
  endfunction

endmodule
