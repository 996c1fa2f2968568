// Test top of the check-node lanes with the entry tag in separate fields.
module tb_cnu
  import gr_ldpc_pkg::*;
#(
  parameter  int unsigned Lanes       = 8,
  parameter  int unsigned QfifoDepth  = 64,
  parameter  int unsigned LayerStates = 4,
  localparam int unsigned TagBits     = $bits(etag_t)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // read phase
  input  logic                      rd_valid_i,
  input  logic                      rd_frame_i,
  input  logic [      ColWidth-1:0] rd_column_i,
  input  logic [        ZWidth-1:0] rd_shift_i,
  input  logic [        ZWidth-1:0] rd_z_i,
  input  logic [    EntryWidth-1:0] rd_entry_i,
  input  logic [   DegreeWidth-1:0] rd_position_i,
  input  logic                      rd_first_i,
  input  logic                      rd_last_i,
  input  logic                      rd_info_i,
  input  logic                      rd_counts_i,
  input  logic [    HdBufWidth-1:0] rd_hd_buf_i,
  input  logic [    ScaleWidth-1:0] rd_scale_i,
  input  logic [   OffsetWidth-1:0] rd_offset_i,
  input  logic [     IterWidth-1:0] rd_iteration_i,
  input  logic [    LayerWidth-1:0] rd_layer_i,
  input  logic [Lanes*AppWidth-1:0] rd_app_i,
  input  logic [Lanes*MsgWidth-1:0] rd_msg_i,
  output logic [       TagBits-1:0] rd_tag_o,
  // write phase
  output logic                      wr_valid_o,
  output logic [       TagBits-1:0] wr_tag_o,
  output logic [Lanes*AppWidth-1:0] wr_app_o,
  output logic [Lanes*MsgWidth-1:0] wr_msg_o,
  output logic                      wr_changed_o,
  // parity
  output logic                      parity_valid_o,
  output logic [       TagBits-1:0] parity_tag_o,
  output logic                      parity_fail_o
);

  function automatic gr_ldpc_cfg_t cnu_cfg();
    gr_ldpc_cfg_t cfg = GR_LDPC_CFG;
    cfg.lanes = Lanes;
    cfg.qfifo_depth = QfifoDepth;
    cfg.layer_states = LayerStates;
    return cfg;
  endfunction

  localparam gr_ldpc_cfg_t CFG = cnu_cfg();

  etag_t rd_tag;
  etag_t wr_tag;
  etag_t parity_tag;

  assign rd_tag = '{
          frame: rd_frame_i,
          column: rd_column_i,
          shift: rd_shift_i,
          z: rd_z_i,
          entry: rd_entry_i,
          position: rd_position_i,
          first: rd_first_i,
          last: rd_last_i,
          info: rd_info_i,
          counts: rd_counts_i,
          hd_buf: rd_hd_buf_i,
          scale: rd_scale_i,
          offset: rd_offset_i,
          iteration: rd_iteration_i,
          layer: rd_layer_i
      };

  gr_ldpc_cnu #(
    .CFG   (CFG),
    .etag_t(etag_t)
  ) u_cnu (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rd_valid_i    (rd_valid_i),
    .rd_tag_i      (rd_tag),
    .rd_app_i      (rd_app_i),
    .rd_msg_i      (rd_msg_i),
    .wr_valid_o    (wr_valid_o),
    .wr_tag_o      (wr_tag),
    .wr_app_o      (wr_app_o),
    .wr_msg_o      (wr_msg_o),
    .wr_changed_o  (wr_changed_o),
    .parity_valid_o(parity_valid_o),
    .parity_tag_o  (parity_tag),
    .parity_fail_o (parity_fail_o)
  );

  assign rd_tag_o     = rd_tag;
  assign wr_tag_o     = wr_tag;
  assign parity_tag_o = parity_tag;

endmodule
