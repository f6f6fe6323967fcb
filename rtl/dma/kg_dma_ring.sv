// DMA ring state and entry FIFO

module kg_dma_ring
  import kg_pkg::*;
  import kg_csr_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter int MAX_OUTSTANDING = 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  ring_cfg_t                       cfg,
    input  logic                            in_valid,
    input  entry_t                          in_entry,
    output logic                            head_ready,
    output logic         [  AXI_ADDR_W-1:0] head_addr,
    input  logic                            head_take,
    output entry_t                          take_entry,
    output logic                            wb_request,
    output logic         [  AXI_ADDR_W-1:0] wb_addr,
    output logic         [RING_INDEX_W-1:0] wb_index,
    input  logic                            wb_take,
    input  logic                            resp_valid,
    input  logic                            resp_writeback,
    input  logic         [             1:0] resp_code,
    output ring_status_t                    status,
    output logic                            ring_event,
    output logic                            halt_event,
    output logic                            drop_event
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int ENTRY_SHIFT = $clog2(ENTRY_BYTES);
  localparam int SEQ_LSB = 32;

  logic running;
  logic start;
  logic [RING_INDEX_W-1:0] alloc_index;
  logic [RING_INDEX_W-1:0] alloc_next;
  logic [RING_INDEX_W-1:0] alloc_from;
  logic [RING_INDEX_W-1:0] alloc_step;
  logic [RING_INDEX_W-1:0] write_next;
  logic ring_full;
  logic [31:0] seq_num;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic wb_pending;

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [LEVEL_W-1:0] level;
  logic fifo_full;
  logic fifo_empty;
  logic head_read;
  logic push;
  logic arrival_drop;
  logic head_drop;
  logic pop;
  entry_t stamped_entry;

  logic resp_live;
  logic resp_error;
  logic advance;
  logic [1:0] drops;
  logic [AXI_ADDR_W-1:ENTRY_SHIFT] head_entry;

  // Compute ring occupancy
  assign write_next = (status.write_index + 1'b1 == cfg.size) ? '0 : status.write_index + 1'b1;
  assign ring_full = (cfg.size < RING_INDEX_W'(2)) || (alloc_next == cfg.read_index);
  assign head_addr = {head_entry, ENTRY_SHIFT'(0)};

  // Classify arrivals and the head
  assign fifo_full = (level == LEVEL_W'(DEPTH));
  assign fifo_empty = (level == '0);
  assign push = running && in_valid && !status.halted && !fifo_full;
  assign arrival_drop = running && in_valid && (status.halted || fifo_full);
  assign head_ready = running && !fifo_empty && !status.halted && !ring_full;
  assign head_drop = running && !fifo_empty && (status.halted || ring_full);
  assign pop = head_take || head_drop;
  assign drops = 2'(arrival_drop) + 2'(head_drop);

  // Start once enabled with nothing in flight
  assign start = !running && cfg.enable && (outstanding == '0);

  // Sort responses
  assign resp_live = resp_valid && running && !status.halted;
  assign resp_error = resp_live && resp_code[1];
  assign advance = resp_live && !resp_code[1] && !resp_writeback;

  // Step the allocation index
  always_comb begin
    if (start) alloc_from = '0;
    else if (running) alloc_from = alloc_next;
    else alloc_from = alloc_index;
  end
  assign alloc_step = (alloc_from + 1'b1 == cfg.size) ? '0 : alloc_from + 1'b1;

  // Keep the index after alloc_index in a register, so that the full check is one compare of
  // registers. The size changes only while the ring is stopped, so the register is recomputed
  // then and at the start, and steps with alloc_index on every take.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_next <= '0;
    end else if (start || !running || head_take) begin
      alloc_next <= alloc_step;
    end
  end

  // Stamp the sequence number into word 1
  always_comb begin
    stamped_entry = in_entry;
    stamped_entry[SEQ_LSB+:32] = seq_num;
  end

  // Read the head whenever one is offered, so that the enable of the wide read register does not
  // wait for the arbitration. A take needs exactly this head, and no write can reach it meanwhile.
  assign head_read = running && !fifo_empty && !status.halted;

  // Entry storage
  kg_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_entries (
      .clk  (clk),
      .re   (head_read),
      .raddr(read_ptr),
      .rdata(take_entry),
      .we   (push),
      .waddr(write_ptr),
      .wdata(stamped_entry)
  );

  // Move FIFO pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else if (!running) begin
      read_ptr <= write_ptr;
      level    <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Count writes in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(head_take || wb_take) - OUTSTANDING_W'(resp_valid);
    end
  end

  // Run, stop and restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (!cfg.enable) begin
      running <= 1'b0;
    end
  end

  // Ring indices and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_index <= '0;
      seq_num <= '0;
      wb_pending <= 1'b0;
      status <= '0;
      ring_event <= 1'b0;
      halt_event <= 1'b0;
      drop_event <= 1'b0;
    end else begin
      ring_event <= advance;
      halt_event <= resp_error;
      drop_event <= (drops != '0);

      if (start) begin
        alloc_index <= '0;
        seq_num <= '0;
        wb_pending <= 1'b0;
        status <= '0;
      end else begin
        if (head_take) alloc_index <= alloc_next;
        if (running && in_valid) seq_num <= seq_num + 1'b1;

        if (advance) status.write_index <= write_next;
        if (resp_error) begin
          status.halted <= 1'b1;
          status.error_resp <= resp_code;
        end

        if (drops != '0) begin
          status.dropped <= 1'b1;
          status.drop_count <= (status.drop_count > COUNT_W'('1) - COUNT_W'(drops)) ? '1 :
              status.drop_count + COUNT_W'(drops);
        end

        if (advance && cfg.writeback_enable) wb_pending <= 1'b1;
        else if (wb_take) wb_pending <= 1'b0;
      end
    end
  end

  // Form the head address from the index of the cycle before, so that the writer picks among registers
  // and not among sums. The address is stale only in the cycle after a take, when the writer waits for
  // its AW to be accepted and takes nothing, and the base changes only while the ring is stopped.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      head_entry <= cfg.base[AXI_ADDR_W-1:ENTRY_SHIFT];
    end else begin
      head_entry <= cfg.base[AXI_ADDR_W-1:ENTRY_SHIFT] + (AXI_ADDR_W - ENTRY_SHIFT)'(alloc_index);
    end
  end

  // Offer the write-back
  assign wb_request = wb_pending && running && !status.halted;
  assign wb_addr = cfg.writeback_addr;
  assign wb_index = status.write_index;

endmodule
