# Glenrock-CTC

Glenrock-CTC is a run-time-configurable double-binary circular turbo decoder
in SystemVerilog. It decodes the 8-state circular recursive systematic code
with an almost-regular permutation of period 4 for bursts of 16 to 4,096
couples, with up to 16 parallel log-MAP SISO windows that use the radix-2x2
traceback organization of "Low-Power Traceback MAP Decoding for Double-Binary
Convolutional Turbo Decoder" (Sections III and IV). It runs on one 64 MHz
clock and targets IHP SG13G2. This is version 1.0, which the ID register
reports (0x47520100).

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

## Folders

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
| `make pnr` | OpenROAD flow layout of the unit `TOP` with the payload configuration, or the gateway configuration with `UNIT_CFG=gateway FLIST=rtl/gateway.f`; `FLOW_TARGET=grt` stops after global routing |
| `make pnr-units` | layout of every unit of both builds (`PNR_UNITS`, `PNR_GATEWAY_UNITS`), then `make pnr-report` |
| `make pnr-report` | cells, area, slack by corner, DRC count and open nets of every laid-out unit, from the flow's reports; fails on a missing or unreadable report and on any violation |
| `make gate` | synthesizes `TOP` at one window and runs one top-level test on the netlist in Icarus, starting from X |

CI (`.ci/run`) runs `make lint elab test formal coverage mutants`, about 25
minutes on 8 cores.

## Measured results

| figure | result | requirement | measured by |
|---|---|---|---|
| throughput, gateway build, N = 2,048, 6 iterations, W_job = 16, read latency 32 cycles | 120.6 Mbit/s (2,173 cycles a job) | at least 100 Mbit/s | `make test` (`dv/top/test_gw_perf.py`) |
| throughput, payload build, N = 2,048, 6 iterations | 70.7 Mbit/s (3,709 cycles a job) | at least 50 Mbit/s | `make test` (`dv/top/test_top_w8.py`) |
| latency, gateway build, N = 48, 8 iterations, CRC stop test never passing, last input read beat to last decoded write beat | 585 cycles | at most 1,000 cycles | `make test` (`dv/top/test_gw_perf.py`) |
| latency, payload build, N = 48, 8 iterations, CRC stop test never passing | 649 cycles | at most 1,000 cycles | `make test` (`dv/top/test_top_w8.py`) |
| gap to floating-point log-MAP at 1% FER, rate 1/2, N = 424, 1,000 frames a point, bit-exact model of both builds | 0.214 dB (1.654 dB against 1.440 dB) | at most 0.25 dB | `make accuracy` |
| encoder, N = 2,048 | 4,106 cycles a job (63.8 Mbit/s) | at least 50 Mbit/s | `make test` (`dv/units/test_encoder.py`) |
| ACS loop alone, slow corner, log-MAP | 8.51 ns logic delay | 14.6 ns | `make timing-acs` |
| traceback loop alone, slow corner | 4.43 ns | 14.6 ns | `make timing-acs` |
| SISO window, payload configuration, synthesis | 80,040 cells, 1.50 mm2 | at most 120,000 cells | `make area` (synthesis of `gr_siso_window` by unit) |
| payload build, W = 8, synthesis | 765,267 cells (137 SRAM macros), 18.44 mm2; 58.5 min wall on a loaded machine, 2.2 GB peak | none stated | `make synth` |
| gateway build, W = 16, synthesis | not repeated for this release (see known issues); the last run, before the decision memory moved to macros, gave 1,801,105 cells (245 SRAM macros), 37.48 mm2, 60.3 min, 4.4 GB peak | none stated | `make synth TOP=gr_ctc_gateway FLIST=rtl/gateway.f` |
| setup slack before placement, slow corner, payload build | +3.23 ns worst (APB read path), no net taken as ideal | no negative slack | `make synth-timing` |
| setup slack before placement, slow corner, gateway build | not repeated for this release (see known issues); the last run gave -8.43 ns in the flop-based decision-memory read, which is now one macro a bank | no negative slack | `make synth-timing TOP=gr_ctc_gateway` |
| layout by unit, both builds | 15 of 31 units through global routing with positive setup and hold slack at both corners (README, Layout); detailed routing not finished, `gr_siso_ctrl` and `gr_ctx_queue` stop in global routing (known issues) | every net routed, no DRC, no negative slack at either corner | `make pnr-units`, `make pnr-report` (README, Layout) |
| netlist of the payload build at one window (143,332 cells, 36 macros), from X in Icarus | control outputs known from the first edge after reset; one job (N = 48, 2 iterations) decoded as the model predicts; 713 cycles in 157 s | known after reset, one top-level test passes | `make gate` |
| netlist of the gateway build at one window (208,006 cells, 32 macros), from X in Icarus | control outputs known from the first edge after reset; one job through the descriptor ring decoded as the model predicts; 650 cycles in 232 s | known after reset, one top-level test passes | `make gate TOP=gr_ctc_gateway FLIST=rtl/gateway.f` |
| line and branch coverage of `rtl/` over the unit and top-level tests of both builds | 99.5% lines, 98.5% branches, 16 of 16 cover points | 90% lines and branches | `make coverage` |
| SymbiYosys proofs (permutation, exactly-once writes, stall bound) | 14 of 14 tasks pass, bounded tasks at the depths in `doc/verification.rst` | every task passes | `make formal` |
| mutants | 36 of 38 killed, 1 proved equivalent by eqy, 1 waived with its reason | at most two waived | `make mutants` |

Window by unit (`make area`, payload configuration; each SRAM macro counts
as one cell). The units are the ones that are laid out alone.

| unit | cells | area (um2) | flops | SRAM macros |
|---|---|---|---|---|
| forward recursion and traceback pair (`u_fwd`, `gr_fwd_proc`) | 24,508 | 262,284 | 714 | |
| backward recursion (`u_bwd`, `gr_bwd_proc`) | 21,060 | 228,042 | 756 | |
| LLR and extrinsic (`u_llr`, `gr_llr`) | 17,448 | 247,071 | 2,006 | |
| sequencer, buffers, branch metrics, write queue (`u_ctrl`, `gr_siso_ctrl`) | 12,297 | 594,001 | 1,922 | 8 |
| boundary store (`u_bnd`, `gr_bnd_store`) | 4,364 | 165,642 | 647 | 2 |
| window level (save select of the boundary store) | 363 | 3,763 | | |
| total | 80,040 | 1,500,803 | 6,045 | 10 |

Of the window's RAM bits, 1,592 are in flops (the write queue and the
sequencer's read slots) and 14,208 in ten RM_IHPSG13_1P_64x64 macros.
Synthesis uses ABC's area script, the default adders and keeps the module
hierarchy (`syn/flow/config.mk`). A flat synthesis of the window gives
about 126,000 cells, most of the difference being buffers that placement
removes again.

## Layout

Both builds are past 40,000 cells, so they are laid out unit by unit through
the stock OpenROAD flow, from one configuration (`syn/flow/config.mk`) and
one SDC (`syn/flow/constraint.sdc`). The window (`gr_siso_ctrl`,
`gr_bnd_store`, `gr_bwd_proc`, `gr_fwd_proc`, `gr_llr`) and the DMA
(`gr_dma_desc`, `gr_dma_rd`, `gr_dma_wr`, `gr_dma_status`, `gr_dma_slots`
and the two ports) are split into their units, and every other unit below
the engine is laid out whole. The gateway's exchange memory at 16 windows
(a crossbar of 128,422 cells at synthesis) is laid out at the payload's
eight windows (`gr_ext_mem`). `make pnr-units` runs every unit, `make pnr
TOP=<unit>` one of them (with `UNIT_CFG=gateway FLIST=rtl/gateway.f` for the
gateway configuration), and `make pnr-report` prints the table from the
flow's reports.

The clock is 15.625 ns. Every input and output has a maximum delay of 30 %
of the cycle and a minimum delay of 0.4 ns, setup uncertainty is 0.25 ns and
hold uncertainty 0.05 ns. The SDC has no false paths, multicycle paths or
other exceptions. The configuration sets a lower utilization for
`gr_bnd_store` and `gr_siso_ctrl` and a hold repair margin of 0.1 ns instead
of 0.2 ns for `gr_iter_ctrl`, each with its reason in the file.

Figures after placement, clock tree synthesis and global routing (`make
pnr-report PNR_STAGE=grt`; cells include the tap cells and the buffers of
the timing repair, area includes the macros). Every unit below has positive
setup and hold slack at both corners. Detailed routing has not finished on
any unit (known issues), so the table has no DRC or open-net figures.

| unit | configuration | cells | macros | area (um2) | setup slow | setup fast | hold slow | hold fast |
|---|---|---|---|---|---|---|---|---|
| `gr_fwd_proc` | payload | 25,632 | 0 | 269,487 | +3.525 | +5.578 | +0.363 | +0.205 |
| `gr_bwd_proc` | payload | 22,600 | 0 | 246,323 | +2.021 | +6.962 | +0.204 | +0.204 |
| `gr_llr` | payload | 20,977 | 0 | 286,135 | +3.612 | +7.930 | +0.310 | +0.201 |
| `gr_bnd_store` | payload | 7,229 | 2 | 198,139 | +0.046 | +3.495 | +0.321 | +0.170 |
| `gr_ilv_agen` | payload | 4,157 | 0 | 40,951 | +1.848 | +7.100 | +0.394 | +0.214 |
| `gr_iter_ctrl` | payload | 8,640 | 0 | 128,084 | +4.534 | +5.385 | +0.096 | +0.124 |
| `gr_crc_combine` | payload | 4,192 | 0 | 44,257 | +3.034 | +7.581 | +0.549 | +0.215 |
| `gr_apb_regs` | payload | 6,332 | 0 | 92,912 | +0.599 | +3.809 | +0.217 | +0.212 |
| `gr_job_setup` | payload | 14,172 | 0 | 186,829 | +5.826 | +8.854 | +0.394 | +0.202 |
| `gr_depuncture` | payload | 23,115 | 0 | 324,565 | +1.822 | +4.392 | +0.426 | +0.200 |
| `gr_dma_rd` | gateway | 33,320 | 0 | 509,901 | +2.334 | +5.572 | +0.485 | +0.203 |
| `gr_encoder` | payload | 8,302 | 4 | 491,481 | +5.715 | +8.808 | +0.256 | +0.206 |
| `gr_out_stage` | payload | 7,611 | 0 | 115,390 | +1.753 | +7.044 | +0.101 | +0.100 |
| `gr_dma_wr` | gateway | 35,487 | 0 | 547,978 | +2.308 | +5.527 | +0.553 | +0.215 |
| `gr_dma_desc` | gateway | 3,063 | 0 | 46,683 | +3.560 | +4.995 | +0.202 | +0.218 |

Slack in ns. The other units of `PNR_UNITS` and `PNR_GATEWAY_UNITS` have no
figures yet (known issues).

## Known issues

- Detailed routing of the units has not finished, so "every net routed, no
  router DRC violation" is not met. Every unit in the table above went
  through placement, clock tree synthesis and global routing with positive
  setup and hold slack at both corners. On the recursion units, the loader
  and the DMA reader and writer, the router's first pass left 12,000 to
  20,000 violations, almost all Metal2 shorts and spacing, with little wire
  on Metal4 and Metal5, and the runs were stopped in the second pass. The
  cause is not established. The platform's global-routing layer adjustment
  (0.05, so 95 % of the tracks count as free) lets global routing fill
  Metal2 and Metal3, but a run of `gr_apb_regs` with 40 % of those layers
  held back had no fewer violations part-way through its first pass (about
  2,000 at 60 %), so that change is not in the configuration. The other suspect is
  the pin spacing of one track that units laid out alone need for their
  ports. This is the second attempt at the layout (the first stopped after
  global routing), and the best figures are those after global routing.
- Of the 31 units, 15 have figures. The two DMA ports stop in the hold
  repair after clock tree synthesis, which needs more buffers than the
  resizer's limit of 20 % of the instances (their many registered outputs,
  as in `gr_iter_ctrl` and `gr_out_stage`, which repair to 0.1 ns).
  `gr_siso_ctrl` and `gr_ctx_queue` stop in global routing: the incremental route after the repair ends with
  a router error (GRT-0183, heap underflow in 3D maze routing), and
  `gr_siso_ctrl` at 30 % utilization ends with congestion instead. Its best
  run, with the repair after global routing skipped, finished global routing
  with -0.37 ns setup at the slow corner (input to output through the
  forward branch metrics, a path that the cut between the branch metrics and
  the forward recursion puts across two port budgets) and -0.44 ns hold
  (input ports to the difference-metric macros, which that repair would
  have buffered). The gateway-configuration variants of the shared units
  and the remaining memory and DMA units (`gr_input_mem`, `gr_ext_mem`,
  `gr_dec_mem`, `gr_dma_status`, `gr_dma_slots`) were still in the flow or
  not started when this release was cut.
- No build has been laid out whole or hierarchically. The glue at the
  levels that hold windows (the window level, 363 cells, `gr_ctc_core`'s own
  boundary exchange and command logic, `gr_ctc_engine`) is not laid out
  alone, and the paths between units are covered by the SDC's port budgets
  (30 % of the cycle on each side), not timed.
- The gateway build was not synthesized at full size again for this
  release, so its cell count and its setup slack before placement are from
  the run before the decision memory moved to macros. That run failed setup
  by 8.43 ns in the flop-based decision-memory read. `gr_dec_mem` in the
  gateway configuration is now 16 RM_IHPSG13_2P_256x16 macros and 615 cells
  (Yosys), and its read address drives 16 macros instead of thousands of
  flops, but the figure has not been measured again.
- No test fills the second job slot of the DMA input reader (`gr_dma_rd`
  takes a new job while one is still being read), so that path is not
  covered (`make coverage`, `doc/verification.rst`).
- The accuracy margin (0.036 dB) is within the statistical noise of 1,000
  frames a point. The loss comes from the sub-window and window-edge
  initialization one iteration late, not from the number formats.
