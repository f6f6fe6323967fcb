// Fetch units with their lane stand-ins

module tb_codegen_lanes
  import kg_pkg::*;
  import tb_codegen_pkg::*;
#(
    parameter int NUM_FETCH = 6
) (
    input  logic                 clk,
    input  logic                 rst_n,
           kg_code_rd_if.client  code_rd,
    output logic [NUM_FETCH-1:0] lane_idle
);

  for (genvar lane = 0; lane < NUM_FETCH; lane++) begin : g_lane
    logic                             load_valid;
    slot_t                            load_slot;
    logic            [CHIP_IDX_W-1:0] load_chip;
    logic            [ SEC_IDX_W-1:0] load_sec_idx;
    primary_code_t                    load_data_code;
    primary_code_t                    load_pilot_code;
    secondary_code_t                  load_sec_code;
    logic                             load_ready;
    logic                             look_valid;
    slot_t                            look_slot;
    logic            [CHIP_IDX_W-1:0] look_chip;
    logic            [ SEC_IDX_W-1:0] look_sec_idx;
    logic                             chip_valid;
    logic            [           2:0] data_chips;
    logic            [           2:0] pilot_chips;
    logic                             sec_chip;
    logic                             chips_ok;

    kg_code_fetch u_fetch (
        .clk            (clk),
        .rst_n          (rst_n),
        .rd_req         (code_rd.req[lane]),
        .rd_store       (code_rd.store[lane]),
        .rd_addr        (code_rd.addr[lane]),
        .rd_gnt         (code_rd.gnt[lane]),
        .rd_rvalid      (code_rd.rvalid[lane]),
        .rd_data        (code_rd.rdata),
        .store_ready    (code_rd.ready),
        .load_valid     (load_valid),
        .load_slot      (load_slot),
        .load_chip      (load_chip),
        .load_sec_idx   (load_sec_idx),
        .load_data_code (load_data_code),
        .load_pilot_code(load_pilot_code),
        .load_sec_code  (load_sec_code),
        .load_ready     (load_ready),
        .look_valid     (look_valid),
        .look_slot      (look_slot),
        .look_chip      (look_chip),
        .look_sec_idx   (look_sec_idx),
        .chip_valid     (chip_valid),
        .data_chips     (data_chips),
        .pilot_chips    (pilot_chips),
        .sec_chip       (sec_chip),
        .chips_ok       (chips_ok)
    );

    tb_codegen_lane #(
        .LANE(lane)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .load_valid     (load_valid),
        .load_slot      (load_slot),
        .load_chip      (load_chip),
        .load_sec_idx   (load_sec_idx),
        .load_data_code (load_data_code),
        .load_pilot_code(load_pilot_code),
        .load_sec_code  (load_sec_code),
        .load_ready     (load_ready),
        .look_valid     (look_valid),
        .look_slot      (look_slot),
        .look_chip      (look_chip),
        .look_sec_idx   (look_sec_idx),
        .chip_valid     (chip_valid),
        .data_chips     (data_chips),
        .pilot_chips    (pilot_chips),
        .sec_chip       (sec_chip),
        .chips_ok       (chips_ok),
        .idle           (lane_idle[lane])
    );
  end

endmodule
