// Slot table of the DMA in flops, with one write port and a read port for each reader.
module gr_dma_slots
  import gr_ctc_pkg::*;
(
    input  logic      clk_i,
    input  logic      wr_valid_i,
    input  slot_t     wr_index_i,
    input  dma_slot_t wr_slot_i,
    input  slot_t     input_index_i,
    output dma_slot_t input_slot_o,
    input  slot_t     output_index_i,
    output dma_slot_t output_slot_o,
    input  slot_t     status_index_i,
    output dma_slot_t status_slot_o
);

  dma_slot_t slots_q[DmaSlots];

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) slots_q[wr_index_i] <= wr_slot_i;
  end

  // READ PORTS

  // Each port carries only the fields that its reader uses and reads the others as zero. Three
  // multiplexers of the whole entry are three times the logic and crowd the routing of the unit.
  always_comb begin
    input_slot_o         = '0;
    input_slot_o.in_addr = slots_q[input_index_i].in_addr;
    input_slot_o.in_len  = slots_q[input_index_i].in_len;
  end

  always_comb begin
    output_slot_o          = '0;
    output_slot_o.out_addr = slots_q[output_index_i].out_addr;
  end

  always_comb begin
    status_slot_o             = '0;
    status_slot_o.status_addr = slots_q[status_index_i].status_addr;
    status_slot_o.post        = slots_q[status_index_i].post;
  end

endmodule
