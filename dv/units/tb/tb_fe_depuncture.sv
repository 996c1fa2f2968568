// Test top for the input loader and the input memory, with flat ports for cocotb.
module tb_fe_depuncture
  import gr_ctc_pkg::*;
#(
  parameter int unsigned WINDOWS = 4
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  abort_i,
  // records from setup
  input  logic                                  job_valid_i,
  output logic                                  job_ready_o,
  input  logic [                  LenWidth-1:0] job_n_i,
  input  logic [                 MaskWidth-1:0] job_mask_i,
  input  logic [              MaskLenWidth-1:0] job_mask_len_i,
  input  logic [                  TagWidth-1:0] job_tag_i,
  input  logic [                  SeqWidth-1:0] job_seq_i,
  input  logic [            SoftCountWidth-1:0] job_soft_count_i,
  input  logic [                  LenWidth-1:0] job_win_len_i,
  input  logic                                  job_empty_i,
  input  logic                                  job_config_error_i,
  // soft input stream
  input  logic                                  s_axis_tvalid_i,
  output logic                                  s_axis_tready_o,
  input  logic [             AxisDataWidth-1:0] s_axis_tdata_i,
  input  logic [                    TagWidth:0] s_axis_tuser_i,
  input  logic                                  s_axis_tlast_i,
  // pending tags kept by the test
  input  logic [               2**TagWidth-1:0] pending_i,
  output logic                                  release_o,
  output logic [                  TagWidth-1:0] release_tag_o,
  // records to the core
  output logic                                  out_valid_o,
  input  logic                                  out_ready_i,
  output logic [                  TagWidth-1:0] out_tag_o,
  output logic [                  SeqWidth-1:0] out_seq_o,
  output logic                                  out_empty_o,
  output logic                                  out_buf_o,
  output logic                                  out_config_error_o,
  output logic                                  out_input_short_o,
  output logic                                  out_input_long_o,
  output logic                                  out_aborted_o,
  output logic                                  out_input_missing_o,
  // buffer release and read back
  input  logic                                  in_release_i,
  input  logic                                  in_release_buf_i,
  input  logic                                  rd_buf_i,
  input  logic [                   WINDOWS-1:0] rd_valid_i,
  input  logic [       WINDOWS*CoupleWidth-1:0] rd_offset_i,
  output logic [WINDOWS*$bits(couple_in_t)-1:0] rd_couple_o,
  output logic                                  discard_o,
  output logic                                  loading_o
);

  function automatic gr_ctc_cfg_t build_cfg();
    gr_ctc_cfg_t cfg;
    cfg = GR_CFG_PAYLOAD;
    cfg.windows = WINDOWS;
    return cfg;
  endfunction

  localparam gr_ctc_cfg_t Cfg = build_cfg();

  job_t       job_in;
  job_t       job_out;
  logic       wr_valid;
  in_wr_req_t wr_req;
  tag_t       query_tag;

  logic                      load_req_valid;
  tag_t                      load_req_tag;
  logic [SoftCountWidth-1:0] load_req_count;
  logic                      unused_load_req;

  assign unused_load_req = ^{load_req_valid, load_req_tag, load_req_count};

  logic       rd_valid  [WINDOWS];
  in_rd_req_t rd_req    [WINDOWS];
  in_rd_rsp_t rd_rsp    [WINDOWS];

  always_comb begin
    job_in                    = '0;
    job_in.ctx.n              = job_n_i;
    job_in.ctx.mask           = job_mask_i;
    job_in.ctx.mask_len       = job_mask_len_i;
    job_in.ctx.tag            = job_tag_i;
    job_in.seq                = job_seq_i;
    job_in.soft_count         = job_soft_count_i;
    job_in.win_len            = job_win_len_i;
    job_in.empty              = job_empty_i;
    job_in.flags.config_error = job_config_error_i;
  end

  gr_depuncture #(
    .CFG(Cfg)
  ) u_loader (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .job_valid_i     (job_valid_i),
    .job_ready_o     (job_ready_o),
    .job_i           (job_in),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_terror_i (1'b0),
    .s_axis_tshort_i (1'b0),
    .load_req_valid_o(load_req_valid),
    .load_req_tag_o  (load_req_tag),
    .load_req_count_o(load_req_count),
    .query_tag_o     (query_tag),
    .query_pending_i (pending_i[query_tag]),
    .release_o       (release_o),
    .release_tag_o   (release_tag_o),
    .in_wr_valid_o   (wr_valid),
    .in_wr_req_o     (wr_req),
    .in_release_i    (in_release_i),
    .in_release_buf_i(in_release_buf_i),
    .job_valid_o     (out_valid_o),
    .job_ready_i     (out_ready_i),
    .job_o           (job_out),
    .discard_o       (discard_o),
    .loading_o       (loading_o)
  );

  for (genvar w = 0; w < WINDOWS; w++) begin : g_read
    assign rd_valid[w] = rd_valid_i[w];
    assign rd_req[w].offset = rd_offset_i[w*CoupleWidth+:CoupleWidth];
    assign rd_couple_o[w*$bits(couple_in_t)+:$bits(couple_in_t)] = rd_rsp[w].couple;
  end

  gr_input_mem #(
    .CFG(Cfg)
  ) u_input_mem (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(wr_valid),
    .wr_req_i  (wr_req),
    .rd_buf_i  (rd_buf_i),
    .rd_valid_i(rd_valid),
    .rd_req_i  (rd_req),
    .rd_rsp_o  (rd_rsp)
  );

  assign out_tag_o           = job_out.ctx.tag;
  assign out_seq_o           = job_out.seq;
  assign out_empty_o         = job_out.empty;
  assign out_buf_o           = job_out.in_buf;
  assign out_config_error_o  = job_out.flags.config_error;
  assign out_input_short_o   = job_out.flags.input_short;
  assign out_input_long_o    = job_out.flags.input_long;
  assign out_aborted_o       = job_out.flags.aborted;
  assign out_input_missing_o = job_out.flags.input_missing;

endmodule
