// Shadow bank checker

module kg_regfile_banks_chk (
    input logic clk,
    input logic rst_n,
    input logic commit_active,
    input logic commit_start,
    input logic commit_busy,
    input logic read_grant,
    input logic write_grant,
    input logic read_request,
    input logic write_fetch
);

  // One user of the bank RAM per cycle
  a_bank_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_grant && read_grant) && !(commit_active && (write_grant || read_grant)));

  // Start a commit only when idle
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |-> !commit_busy);

  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_start);

  // Read and write the bank in one cycle
  c_read_with_write :
  cover property (@(posedge clk) disable iff (!rst_n) read_request && write_fetch);

endmodule
