// Secondary-code sign collection and sync results

module kg_loop_sync
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input  logic                            clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // Strobes are shared by every update module
    input  logic         [            15:0] step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            dump_item,
    input  logic                            sync_item,
    input  logic                            live,
    /* verilator lint_off UNUSEDSIGNAL */
    // Channel, generation and scores of a result are checked or reported elsewhere
    input  sync_result_t                    result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sync_row_t                       row,
    input  logic                            tracking_10ms,
    input  logic                            epoch,
    input  logic         [   SEC_IDX_W-1:0] sec_idx,
    input  logic                            prompt_negative,
    input  logic                            pll_lock,
    input  logic                            loss,
    input  logic                            side_step,
    input  logic                            enable,
    input  logic         [SYNC_COUNT_W-1:0] sign_setting,
    output sync_row_t                       row_next,
    output logic                            apply,
    output logic                            request,
    output logic                            found,
    output logic                            failed,
    output logic                            stale
);

  localparam int SIGN_INDEX_W = $clog2(SYNC_MAX_SIGNS);

  logic collect;
  logic continuing;
  logic [SEC_IDX_W:0] expected_sum;
  logic [SEC_IDX_W-1:0] expected_idx;
  logic [SYNC_COUNT_W-1:0] count_base;
  logic [SEC_IDX_W-1:0] start_base;
  logic sign;
  sync_row_t collected;
  sync_row_t after_result;
  logic full;

  // Index that continues the vector
  assign expected_sum = (SEC_IDX_W + 1)'(row.start_idx) + (SEC_IDX_W + 1)'(row.count);
  assign expected_idx = (expected_sum >= (SEC_IDX_W + 1)'(SECONDARY_LEN)) ?
      SEC_IDX_W'(expected_sum - (SEC_IDX_W + 1)'(SECONDARY_LEN)) : SEC_IDX_W'(expected_sum);

  always_ff @(posedge clk) begin
    // Decide whether this dump adds a sign
    if (step[12]) begin
      collect <= dump_item && live && row.state == SYNC_COLLECT && tracking_10ms && epoch && enable && pll_lock;
      continuing <= (row.count != '0) && (sec_idx == expected_idx);
      sign <= !prompt_negative;
    end

    // Append the sign
    if (step[13]) begin
      collected <= row;
      full      <= 1'b0;
      if (collect) begin
        collected.signs[count_base[SIGN_INDEX_W-1:0]] <= sign;
        collected.count                               <= count_base + 1'b1;
        collected.start_idx                           <= start_base;
        if (!continuing) collected.signs <= SYNC_MAX_SIGNS'(sign) << count_base;
        if (count_base + 1'b1 == sync_sign_count(sign_setting)) begin
          collected.state <= SYNC_WAIT;
          full            <= 1'b1;
        end
      end else if (dump_item && row.state == SYNC_COLLECT) begin
        collected.count <= '0;
      end
    end
  end

  assign count_base = continuing ? row.count : '0;
  assign start_base = continuing ? row.start_idx : sec_idx;

  // Take a result only while its request is out
  always_comb begin
    after_result = row;
    found = 1'b0;
    failed = 1'b0;
    stale = sync_item;
    if (sync_item && live && row.state == SYNC_WAIT) begin
      stale = 1'b0;
      if (result.found) begin
        found                 = 1'b1;
        after_result.state    = SYNC_FOUND;
        after_result.offset   = result.offset;
        after_result.polarity = result.polarity;
      end else begin
        failed             = 1'b1;
        after_result.state = SYNC_COLLECT;
        after_result.count = '0;
      end
    end
  end

  // Loss clears the sync, and a subcarrier step restarts an unfinished one
  always_comb begin
    row_next = sync_item ? after_result : collected;
    apply    = 1'b0;
    request  = 1'b0;
    if (dump_item && live) begin
      if (loss || (side_step && row.state != SYNC_DONE)) begin
        row_next.state = SYNC_COLLECT;
        row_next.count = '0;
      end else if (row.state == SYNC_FOUND) begin
        row_next.state = SYNC_DONE;
        apply          = 1'b1;
      end else begin
        request = full;
      end
    end
  end

endmodule
