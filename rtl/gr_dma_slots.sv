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

  assign input_slot_o  = slots_q[input_index_i];
  assign output_slot_o = slots_q[output_index_i];
  assign status_slot_o = slots_q[status_index_i];

endmodule
