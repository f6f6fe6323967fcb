// Late-update correction port

interface kg_late_fix_if #(
    parameter int LATE_W = 8
);
  import kg_pkg::*;

  // Stage B
  logic                        cmd_late;
  logic        [   LATE_W-1:0] cmd_lateness;
  logic signed [CARR_RATE_W:0] cmd_carr_factor;
  logic signed [CODE_RATE_W:0] cmd_code_factor;
  logic                        loop_late;
  logic        [   LATE_W-1:0] loop_lateness;
  logic signed [CARR_RATE_W:0] loop_carr_factor;
  logic signed [CODE_RATE_W:0] loop_code_factor;

  // Stage C
  logic        [ MS_IDX_W-1:0] ms_idx;

  // Stage D
  nco_state_t                  state;

  // Stage E
  nco_state_t                  fixed_state;

  modport nco(
      output cmd_late,
      output cmd_lateness,
      output cmd_carr_factor,
      output cmd_code_factor,
      output loop_late,
      output loop_lateness,
      output loop_carr_factor,
      output loop_code_factor,
      output ms_idx,
      output state,
      input fixed_state
  );
  modport fix(
      input cmd_late,
      input cmd_lateness,
      input cmd_carr_factor,
      input cmd_code_factor,
      input loop_late,
      input loop_lateness,
      input loop_carr_factor,
      input loop_code_factor,
      input ms_idx,
      input state,
      output fixed_state
  );
endinterface
