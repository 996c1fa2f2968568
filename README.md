# Glenrock-CTC

Glenrock-CTC is a run-time-configurable double-binary circular turbo decoder
in SystemVerilog. It decodes the 8-state circular recursive systematic code
with an almost-regular permutation of period 4 for bursts of 16 to 4,096
couples, with up to 16 parallel log-MAP SISO windows that use the radix-2x2
traceback organization of "Low-Power Traceback MAP Decoding for Double-Binary
Convolutional Turbo Decoder" (Sections III and IV). It runs on one 64 MHz
clock and targets IHP SG13G2.

```
            APB4                    s_axis (64-bit soft values, tag + start of burst in TUSER)
              |                        |
        gr_apb_regs --> gr_ctx_queue --> gr_job_setup --> gr_depuncture --> gr_input_mem (ping-pong)
              ^                                                                  |
              |                     gr_ctc_core                                  v
              |     +------------------------------------------------------------------+
              |     | gr_iter_ctrl   W x (gr_ilv_agen + gr_siso_window)   gr_ext_mem    |
              |     |                 BMU, backward ACS, difference      exchange and  |
              |     | gr_crc_combine  metrics, forward ACS, traceback,   decision      |
              |     |                 LLR, boundary store                memory        |
              |     +------------------------------------------------------------------+
              |                                    |
          status FIFO <---------------------- gr_out_stage --> m_axis_dec (decoded bits)
                                                   |
                                               gr_encoder ---> m_axis_enc (re-encoded codeword)
```

In the gateway build the DMA takes the place of the streams and the encoder:

```
  m_axi AR, R   <-- gr_dma_rd_port <-- gr_dma_desc (descriptor ring) --> gr_ctx_queue
                                   <-- gr_dma_rd (soft input)        --> gr_depuncture
  m_axi AW, W, B <-- gr_dma_wr_port <-- gr_dma_wr (decoded bits)      <-- gr_out_stage
                                    <-- gr_dma_status (status word)   --> status FIFO
```

## Features

- Payload build (`gr_ctc_payload`): 8 SISO windows, AXI4-Stream soft input
  (eight 8-bit values a beat), decoded bits and re-encoded codeword on
  AXI4-Stream, APB4 control, interrupt.
- Gateway build (`gr_ctc_gateway`): 16 SISO windows, decode only, one AXI4
  master (64-bit addresses, 128-bit data) that fetches job descriptors from
  a ring, reads the soft input, writes the decoded bits and a status word
  a job, APB4 control, interrupt. Up to eight jobs in flight, descriptor
  prefetch, input of the next job read while the current one decodes,
  error responses handled per job, QUIESCE before reset.
- Per job: N = 16 to 4,096 couples, ARP parameters P0 to P3, a puncture mask
  of 1 to 32 positions, 1 to 16 iterations, max-log-MAP or log-MAP,
  extrinsic scale in sixteenths, CRC-16 or CRC-32 stop test, early stop on
  hard-decision agreement, 1 to W windows, optional re-encoding (payload).
- 64-entry context queue, ping-pong input, decision and encoder buffers, so
  load, decode and output of consecutive jobs overlap.
- Tagged bursts with a start-of-burst bit, framing errors reported per job,
  abort, statuses in push order with tag and sequence number.
- Banked exchange memory with per-window in-order queues and per-bank
  round-robin arbitration, so contended interleaver parameters decode
  correctly.

The specification is in `doc/`: `algorithm.rst` (code, interleaver,
fixed-point arithmetic, schedule), `interface.rst` (ports, registers,
streams, errors, reset), `microarchitecture.rst` and `design_review.rst`.
The register header for software is `sw/gr_ctc_regs.h`.

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, file lists `payload.f` and `gateway.f`, lint wrappers and waivers in `rtl/lint/` |
| `dv/model/` | NumPy reference model (`gr_model`), floating-point decoder, model tests, accuracy run |
| `dv/units/` | unit testbenches (cocotb on Verilator) |
| `dv/top/` | top-level testbenches of both builds |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration check, flow configuration and constraints, area and timing reports, ACS timing setup |
| `doc/` | specification (reStructuredText) |
| `sw/` | register header |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, Verible and the OpenROAD flow with the IHP SG13G2 PDK
(`FLOW_HOME`, `PDK_ROOT`). Python packages: cocotb 2.1.0, cocotbext-axi
0.1.28, cocotbext-apb 1.1.0, pytest 9.2.0, pytest-xdist 3.8.0 and NumPy
2.4.6. `.ci/run` installs them and runs the CI targets.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the payload build at W = 1 and W = 8 and the gateway build at W = 16 |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make test` | model tests, unit tests and top-level tests on fixed seeds |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line and branch coverage over the test suite |
| `make mutants` | the mutant table run against its tests |
| `make accuracy` | accuracy of the bit-exact model against the floating-point decoder |
| `make timing-acs` | ACS and traceback loops synthesized and timed alone at the slow corner |
| `make synth` | OpenROAD flow synthesis of `TOP` (default `gr_ctc_payload`, `FLIST=rtl/gateway.f` for the gateway), with run time and peak memory |
| `make synth-timing` | setup timing of the synthesized `TOP` at the slow corner, before placement |
| `make area` | hierarchical synthesis of `TOP` (default `gr_siso_window`), cells, area, flops and RAM bits by unit |
| `make pnr` | OpenROAD flow layout of `TOP`; `FLOW_TARGET=grt` stops after global routing and reports slack by corner |

CI (`.ci/run`) runs `make lint elab test formal coverage mutants`, about 25
minutes on 8 cores.

## Measured results

| figure | result | requirement | measured by |
|---|---|---|---|
| throughput, gateway build, N = 2,048, 6 iterations, W_job = 16, read latency 32 cycles | 120.6 Mbit/s (2,173 cycles a job) | at least 100 Mbit/s | `make test` (`dv/top/test_gw_perf.py`) |
| throughput, payload build, N = 2,048, 6 iterations | 70.7 Mbit/s (3,709 cycles a job) | at least 50 Mbit/s | `make test` (`dv/top/test_top_w8.py`) |
| latency, gateway build, N = 48, 8 iterations, CRC stop test never passing, last input read beat to last decoded write beat | 585 cycles | at most 1,000 cycles | `make test` (`dv/top/test_gw_perf.py`) |
| latency, payload build, N = 48, 8 iterations, CRC stop test never passing | 649 cycles | at most 1,000 cycles | `make test` (`dv/top/test_top_w8.py`) |
| gap to floating-point log-MAP at 1% FER, rate 1/2, N = 424, 1,000 frames a point | 0.214 dB (1.654 dB against 1.440 dB) | at most 0.25 dB | `make accuracy` |
| encoder, N = 2,048 | 4,106 cycles a job (63.8 Mbit/s) | at least 50 Mbit/s | `make test` (`dv/units/test_encoder.py`) |
| ACS loop alone, slow corner, log-MAP | 8.51 ns logic delay | 14.6 ns | `make timing-acs` |
| traceback loop alone, slow corner | 4.43 ns | 14.6 ns | `make timing-acs` |
| SISO window, payload configuration, synthesis | 79,894 cells, 1.50 mm2 | at most 120,000 cells | `make synth TOP=gr_siso_window` (by unit: `make area`) |
| payload build, W = 8, synthesis | 759,882 cells (145 SRAM macros), 18.87 mm2; 29.6 min, 2.2 GB peak | none stated | `make synth` |
| gateway build, W = 16, synthesis | 1,801,105 cells (245 SRAM macros), 37.48 mm2; 60.3 min, 4.4 GB peak | none stated | `make synth TOP=gr_ctc_gateway FLIST=rtl/gateway.f` |
| setup slack before placement, slow corner, payload build | +3.31 ns worst (APB read path), with the synchronized reset net taken as ideal | no negative slack | `make synth-timing` |
| setup slack before placement, slow corner, gateway build | -8.43 ns, 529 endpoints in the decision-memory read, see known issues | no negative slack | `make synth-timing TOP=gr_ctc_gateway` |
| backward processor alone, after global routing | setup +1.21 ns slow, +6.67 ns fast; hold +0.46 ns slow, +0.199 ns fast; 23,149 instances | no negative slack | `make pnr TOP=gr_bwd_proc FLOW_TARGET=grt` |
| forward processor with the traceback pair alone, after global routing | setup +2.57 ns slow, +5.24 ns fast; hold +0.69 ns slow, +0.200 ns fast; 26,413 instances | no negative slack | `make pnr TOP=gr_fwd_proc FLOW_TARGET=grt` |
| LLR unit alone, after global routing | setup +2.67 ns slow, +7.51 ns fast; hold +0.59 ns slow, +0.195 ns fast; 22,727 instances | no negative slack | `make pnr TOP=gr_llr FLOW_TARGET=grt` |
| line and branch coverage of `rtl/` over the unit and top-level tests of both builds | 99.3% lines, 98.2% branches, 16 of 16 cover points | 90% lines and branches | `make coverage` |
| SymbiYosys proofs (permutation, exactly-once writes, stall bound) | 14 of 14 tasks pass, bounded tasks at the depths in `doc/verification.rst` | every task passes | `make formal` |
| mutants | 36 of 38 killed, 1 proved equivalent by eqy, 1 waived with its reason | at most two waived | `make mutants` |

Window by unit (`make area`, payload configuration; each SRAM macro counts
as one cell):

| unit | cells | area (um2) | flops | SRAM macros |
|---|---|---|---|---|
| forward recursion and traceback pair (`u_fwd`) | 24,602 | 264,418 | 714 | |
| backward recursion (`u_bwd`) | 21,089 | 230,891 | 756 | |
| LLR and extrinsic (`u_llr`) | 17,381 | 247,196 | 2,006 | |
| sequencer and read slots (`u_seq`) | 5,074 | 83,264 | 936 | |
| write queue and stage registers (top level) | 5,067 | 88,382 | 986 | |
| boundary store (`u_bnd`) | 4,370 | 165,696 | 647 | 2 |
| forward branch metrics (`u_fwd_bmu`) | 1,151 | 10,473 | | |
| backward branch metrics (`u_bwd_bmu`) | 1,140 | 10,387 | | |
| difference-metric memory (`u_dm`) | 10 | 202,000 | | 4 |
| sub-window buffer (`u_swin`) | 10 | 202,000 | | 4 |
| total | 79,894 | 1,504,708 | 6,045 | 10 |

Of the window's RAM bits, 1,592 are in flops (the write queue and the
sequencer's read slots) and 14,208 in ten RM_IHPSG13_1P_64x64 macros.
Synthesis uses ABC's area script, the default adders and keeps the module
hierarchy (`syn/flow/config.mk`). A flat synthesis of the window gives
about 126,000 cells, most of the difference being buffers that placement
removes again.

## Known issues

- Neither build has been laid out whole (`make pnr` of `gr_ctc_payload`
  and `gr_ctc_gateway`). The recursion units and the LLR unit were taken
  through placement, clock tree and global routing alone, detailed routing
  was not run, and the flow repairs setup only up to zero slack.
- Hold slack at the fast corner after global routing is 0.195 ns for
  `gr_llr` and 0.199 ns for `gr_bwd_proc`, positive but just under the
  flow's 0.2 ns hold margin. The hold repair puts a delay cell of about
  0.56 ns (slow corner) on the D pin of each enabled recursion register,
  inside the loop, and the figures above include it.
- Before placement the gateway build fails setup in the decision-memory
  read: the output stage's read-address registers drive 1,000 to 4,600
  loads of the flop-based decision memory unbuffered, and `make
  synth-timing` still reports -8.43 ns with the four largest of those nets
  taken as ideal. It needs a placed run to tell whether buffering closes
  it, or per-bank copies of the read address in the RTL.
- The synchronized reset also drives PREADY and the APB access logic, so a
  net of about 22,000 loads reaches data pins. Before placement
  `make synth-timing` times that net as ideal in a second pass (its first
  pass fails on the unbuffered net alone). Its buffered delay after
  placement has not been measured on a whole build.
- The gateway tests are written for 16 windows. Run on a two-window build,
  ten of them fail and one was stopped for its run time (among them
  r9_read_error_mid_burst, s2_rejected_descriptor, s5_quiesce_before_reset,
  status_order and the abort and reset tests). Seven of the ten build jobs
  wider than two windows and expect them to decode. Whether any of those failures is a fault of the design at two
  windows has not been analysed. `dv/top/test_gw_small.py` runs the eight
  that pass at that size.
- The accuracy margin (0.036 dB) is within the statistical noise of 1,000
  frames a point. The loss comes from the sub-window and window-edge
  initialization one iteration late, not from the number formats.
