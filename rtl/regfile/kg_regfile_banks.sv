// Shadow banks and commit readout

module kg_regfile_banks
  import kg_pkg::*;
  import kg_build_pkg::*;
#(
    localparam int BANK_WORDS  = 16,
    localparam int BANK_WORD_W = 4,
    localparam int BANK_DEPTH  = NUM_CHANNELS * BANK_WORDS,
    localparam int BANK_ADDR_W = $clog2(BANK_DEPTH)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 read_request,
    input  logic               [BANK_ADDR_W-1:0] read_addr,
    output logic                                 read_grant,
    input  logic                                 write_fetch,
    input  logic                                 write_store,
    input  logic               [BANK_ADDR_W-1:0] write_addr,
    input  logic               [           31:0] write_data,
    output logic                                 write_grant,
    output logic               [           31:0] rdata,
    input  logic                                 commit_start,
    input  channel_t                             commit_channel,
    input  host_cmd_e                            commit_op,
    input  logic                                 commit_rates,
    output logic                                 commit_busy,
           kg_stream_if.source                   host_cmds
);

  logic commit_active;
  channel_t commit_channel_q;
  host_cmd_e commit_op_q;
  logic commit_rates_q;
  logic [BANK_WORD_W-1:0] commit_word;
  logic commit_issue_done;
  logic commit_capture;
  logic [BANK_WORD_W-1:0] commit_capture_word;
  // Reserved bits of the buffer are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANK_WORDS-1:0][31:0] commit_buf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_valid;
  host_cmd_t cmd_data;
  logic bank_en;
  logic bank_we;
  logic [BANK_ADDR_W-1:0] bank_addr;

  assign commit_busy = commit_active || cmd_valid;

  // Arbitrate the RAM: commit, bank store, read, bank fetch
  assign write_grant = !commit_active && (write_store || (write_fetch && !read_request));
  assign read_grant  = !commit_active && read_request && !write_store;

  always_comb begin
    bank_en   = 1'b0;
    bank_we   = 1'b0;
    bank_addr = write_addr;
    if (commit_active) begin
      bank_en   = !commit_issue_done && (int'(commit_channel_q) < NUM_CHANNELS);
      bank_addr = BANK_ADDR_W'({commit_channel_q, commit_word});
    end else if (write_grant) begin
      bank_en = 1'b1;
      bank_we = write_store;
    end else if (read_grant) begin
      bank_en   = 1'b1;
      bank_addr = read_addr;
    end
  end

  kg_ram_1p #(
      .WIDTH(32),
      .DEPTH(BANK_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (bank_en),
      .we   (bank_we),
      .addr (bank_addr),
      .wdata(write_data),
      .rdata(rdata)
  );

  // Commit readout
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_active <= 1'b0;
      commit_word <= '0;
      commit_issue_done <= 1'b0;
      commit_capture <= 1'b0;
      cmd_valid <= 1'b0;
    end else begin
      commit_capture <= commit_active && !commit_issue_done;
      if (commit_start) begin
        commit_active <= 1'b1;
        commit_word <= '0;
        commit_issue_done <= 1'b0;
      end else if (commit_active) begin
        if (!commit_issue_done) begin
          commit_word <= commit_word + 1'b1;
          if (commit_word == BANK_WORD_W'(BANK_WORDS - 1)) commit_issue_done <= 1'b1;
        end else if (!commit_capture) begin
          commit_active <= 1'b0;
          cmd_valid <= 1'b1;
        end
      end
      if (host_cmds.valid && host_cmds.ready) cmd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    commit_capture_word <= commit_word;
    if (commit_start) begin
      commit_channel_q <= commit_channel;
      commit_op_q <= commit_op;
      commit_rates_q <= commit_rates;
      commit_buf <= '0;
    end else if (commit_capture && int'(commit_channel_q) < NUM_CHANNELS) begin
      commit_buf[commit_capture_word] <= rdata;
    end
  end

  // Assemble the command
  always_comb begin
    cmd_data = '0;
    cmd_data.op = commit_op_q;
    cmd_data.rates = commit_rates_q && (commit_op_q == HOST_CMD_LOOP);
    cmd_data.channel = commit_channel_q;
    cmd_data.ref_sample = {commit_buf[1][15:0], commit_buf[0]};
    cmd_data.move_sample = {commit_buf[3][15:0], commit_buf[2]};
    cmd_data.ref_chip = commit_buf[4][13:0];
    cmd_data.ref_ms_idx = commit_buf[4][19:16];
    cmd_data.ref_sec_idx = commit_buf[4][30:20];
    cmd_data.ref_code_frac = commit_buf[5];
    cmd_data.carr_rate = commit_buf[6];
    cmd_data.data_code.w = commit_buf[7][12:0];
    cmd_data.data_code.p = commit_buf[7][29:16];
    cmd_data.pilot_code.w = commit_buf[8][12:0];
    cmd_data.pilot_code.p = commit_buf[8][29:16];
    cmd_data.sec_code.w = commit_buf[9][10:0];
    cmd_data.sec_code.p = commit_buf[9][27:16];
    cmd_data.code_spacing = commit_buf[10][7:0];
    cmd_data.subc_spacing = commit_buf[10][15:8];
    cmd_data.antenna = commit_buf[10][16];
    cmd_data.loop_cfg.pll_k1 = commit_buf[11][15:0];
    cmd_data.loop_cfg.pll_k2 = commit_buf[11][31:16];
    cmd_data.loop_cfg.pll_k3 = commit_buf[12][15:0];
    cmd_data.loop_cfg.fll_k1 = commit_buf[12][31:16];
    cmd_data.loop_cfg.fll_k2 = commit_buf[13][15:0];
    cmd_data.loop_cfg.dll_k1 = commit_buf[13][31:16];
    cmd_data.loop_cfg.sll_k1 = commit_buf[14][15:0];
    cmd_data.loop_cfg.coherent_epochs = commit_buf[15][3:0];
    cmd_data.loop_cfg.lock_count = commit_buf[15][11:4];
    cmd_data.loop_cfg.reacquire = commit_buf[15][12];
    cmd_data.loop_cfg.stream_mode = commit_buf[15][13];
    cmd_data.loop_cfg.cn0_lock_min = commit_buf[15][31:16];
  end

  assign host_cmds.valid = cmd_valid;
  assign host_cmds.data  = cmd_data;

endmodule
