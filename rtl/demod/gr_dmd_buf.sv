// Per-carrier ring buffer of filtered sample pairs with a read port for each reader.
module gr_dmd_buf #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG           = gr_dmd_pkg::GR_DMD_CFG,
  parameter type                     sample_t      = gr_dmd_pkg::sample_t,
  parameter type                     written_t     = gr_dmd_pkg::written_t,
  parameter type                     ring_rd_req_t = gr_dmd_pkg::ring_rd_req_t,
  parameter type                     ring_word_t   = gr_dmd_pkg::ring_word_t
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // filtered samples
  input  logic         in_valid_i,
  input  sample_t      in_sample_i,
  // word written
  output logic         written_valid_o,
  output written_t     written_o,
  // acquisition reads
  input  logic         acq_rd_valid_i,
  input  ring_rd_req_t acq_rd_i,
  output ring_word_t   acq_rd_data_o,
  // tracker reads
  input  logic         trk_rd_valid_i,
  input  ring_rd_req_t trk_rd_i,
  output ring_word_t   trk_rd_data_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned Carriers = CFG.carriers;
  localparam int unsigned CarrierIndexWidth = (Carriers > 1) ? $clog2(Carriers) : 1;
  localparam int unsigned Words = ring_words(CFG);
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned Depth = Carriers * Words;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned WordWidth = $bits(ring_word_t);
  localparam int unsigned Readers = 2;

  typedef logic [CarrierIndexWidth-1:0] carrier_index_t;
  typedef logic [AddrWidth-1:0] ring_addr_t;
  typedef logic [WordBits-1:0] word_addr_t;

  // Word w of carrier c sits at c x Words + (w mod Words).
  function automatic ring_addr_t ring_address(carrier_t carrier, word_addr_t word);
    return ring_addr_t'({carrier, word});
  endfunction

  carrier_index_t in_index;
  word_addr_t     in_word;
  logic           write;
  ring_addr_t     write_addr;
  ring_word_t     write_word;

  assign in_index = carrier_index_t'(in_sample_i.carrier);
  assign in_word  = word_addr_t'(in_sample_i.index >> 1);
  assign write    = in_valid_i && in_sample_i.index[0];

  // EVEN SAMPLES

  iq_t even_q[Carriers];

  always_ff @(posedge clk_i) begin
    if (in_valid_i && !in_sample_i.index[0]) even_q[in_index] <= in_sample_i.iq;
  end

  assign write_addr = ring_address(in_sample_i.carrier, in_word);
  assign write_word = '{odd: in_sample_i.iq, even: even_q[in_index]};

  // WRITTEN EVENTS

  // The event follows the write by a cycle, so a read requested in the event's own cycle
  // already returns the new word.
  logic     written_valid_q;
  written_t written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
    end else begin
      written_valid_q <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      written_q.carrier <= in_sample_i.carrier;
      written_q.word    <= in_sample_i.index >> 1;
    end
  end

  assign written_valid_o = written_valid_q;
  assign written_o       = written_q;

  // READ PORTS

  // Each reader has its own copy of the ring. The RAM is read in the request's own cycle and its
  // output registered, so the word is valid two cycles after the request. The register sits
  // after the RAM because the macro's clock-to-output delay leaves no room for the readers'
  // logic in the same cycle.
  //
  // The macros do not define a read of the word being written. A reader meets the writer only
  // when a carrier's samples come faster than the rate limit, so that read is kept off the RAM
  // and returns the word being written.
  logic         [Readers-1:0] rd_valid;
  ring_rd_req_t [Readers-1:0] rd_req;
  ring_addr_t   [Readers-1:0] rd_addr;
  logic         [Readers-1:0] rd_collide;
  ring_word_t   [Readers-1:0] rd_data;
  logic         [Readers-1:0] rd_valid_q;
  logic         [Readers-1:0] rd_collide_q;
  ring_word_t   [Readers-1:0] bypass_q;
  ring_word_t   [Readers-1:0] rd_data_q;

  assign rd_valid = {trk_rd_valid_i, acq_rd_valid_i};
  assign rd_req   = {trk_rd_i, acq_rd_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= '0;
      rd_collide_q <= '0;
    end else begin
      rd_valid_q   <= rd_valid;
      rd_collide_q <= rd_collide;
    end
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : g_copies
    assign rd_addr[reader] = ring_address(
        rd_req[reader].carrier, word_addr_t'(rd_req[reader].addr)
    );
    assign rd_collide[reader] = rd_valid[reader] && write && rd_addr[reader] == write_addr;

    gr_ram_2p #(
      .DEPTH(Depth),
      .WIDTH(WordWidth)
    ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_addr),
      .wdata_i(write_word),
      .wmask_i({WordWidth{1'b1}}),
      .re_i   (rd_valid[reader] && !rd_collide[reader]),
      .raddr_i(rd_addr[reader]),
      .rdata_o(rd_data[reader])
    );

    always_ff @(posedge clk_i) begin
      if (rd_collide[reader]) bypass_q[reader] <= write_word;
      if (rd_valid_q[reader]) begin
        rd_data_q[reader] <= rd_collide_q[reader] ? bypass_q[reader] : rd_data[reader];
      end
    end
  end

  assign acq_rd_data_o = rd_data_q[0];
  assign trk_rd_data_o = rd_data_q[1];

  // ASSERTIONS

`ifndef SYNTHESIS
  // Tracks which half of a pair each carrier expects next, to check that every word is written
  // from its own even sample.
  logic [Carriers-1:0] odd_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_next_q <= '0;
    end else if (in_valid_i) begin
      odd_next_q[in_index] <= !in_sample_i.index[0];
    end
  end

  a_carrier_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> 32'(in_sample_i.carrier) < Carriers);

  a_pairs_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_sample_i.index[0] == odd_next_q[in_index]);

  a_acq_carrier_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_rd_valid_i |-> 32'(acq_rd_i.carrier) < Carriers);

  a_trk_carrier_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_rd_valid_i |-> 32'(trk_rd_i.carrier) < Carriers);

  // Carriers whose filtered samples came closer than the rate limit since reset. The filter's
  // latency is fixed, so this is the carrier's RATE_ERROR condition.
  logic [Carriers-1:0] fast_q;
  logic [Carriers-1:0][$clog2(MfRateGap+1)-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_q  <= '0;
      since_q <= '{default: '1};
    end else begin
      for (int unsigned carrier = 0; carrier < Carriers; carrier++) begin
        if (32'(since_q[carrier]) < MfRateGap) since_q[carrier] <= since_q[carrier] + 1'b1;
      end
      if (in_valid_i) begin
        since_q[in_index] <= '0;
        if (32'(since_q[in_index]) < MfRateGap - 1) fast_q[in_index] <= 1'b1;
      end
    end
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : g_collision_checks
    a_collision_only_fast :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_collide[reader] |-> fast_q[in_index] || (in_valid_i
        && 32'(since_q[in_index]) < MfRateGap - 1));
  end

  a_written_follows_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |=> written_valid_o);

  if (2 ** WordBits != Words || $bits(acq_rd_i.addr) != WordBits) begin : g_words_check
    $error("the ring must hold a power of two of words, addressed by the read request");
  end
`endif

endmodule
