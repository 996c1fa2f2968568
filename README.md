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
| `make pnr-slack` | slack by corner of the finished layout of `TOP`, or with `SLACK_STAGE=cts` of its placement after clock tree synthesis |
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
| gateway build, W = 16, synthesis | 1,590,609 cells (261 SRAM macros), 35.88 mm2; 2 h 59 min wall on a loaded machine, 4.3 GB peak | none stated | `make synth TOP=gr_ctc_gateway FLIST=rtl/gateway.f` |
| setup slack before placement, slow corner, payload build | +3.23 ns worst (APB read path), no net taken as ideal | no negative slack | `make synth-timing` |
| setup slack before placement, slow corner, gateway build | +3.66 ns worst (APB read path), no net taken as ideal | no negative slack | `make synth-timing TOP=gr_ctc_gateway` |
| layout by unit, both builds | 10 of 31 units through the whole flow with every net routed, no DRC violation and positive setup and hold slack at both corners; 8 more through global routing with positive slack at both corners; `gr_siso_ctrl` stops in global routing (README, Layout; known issues) | every net routed, no DRC, no negative slack at either corner | `make pnr-units`, `make pnr-report` (README, Layout) |
| netlist of the payload build at one window (143,332 cells, 36 macros), from X in Icarus | control outputs known from the first edge after reset; one job (N = 48, 2 iterations) decoded as the model predicts; 713 cycles in 157 s | known after reset, one top-level test passes | `make gate` |
| netlist of the gateway build at one window (208,006 cells, 32 macros), from X in Icarus | control outputs known from the first edge after reset; one job through the descriptor ring decoded as the model predicts; 650 cycles in 232 s | known after reset, one top-level test passes | `make gate TOP=gr_ctc_gateway FLIST=rtl/gateway.f` |
| line and branch coverage of `rtl/` over the unit and top-level tests of both builds | 99.5% lines, 98.5% branches, 16 of 16 cover points | 90% lines and branches | `make coverage` |
| SymbiYosys proofs (permutation, exactly-once writes, stall bound, DMA accounting, dropped input jobs, write responses, QUIESCE drain bound) | 23 of 23 tasks pass, bounded tasks at the depths in `doc/verification.rst`; 831 s wall with `FORMAL_JOBS=2` | every task passes | `make formal` |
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
other exceptions. Pins sit two tracks apart. The configuration sets a lower
utilization for the units that are mostly macros and for `gr_iter_ctrl`
(whose 2,448 ports need the longer edge), and a hold repair margin of 0.1 ns
instead of 0.2 ns for the units whose ports mostly go straight to or from a
register, each with its reason in the file.

Units through the whole flow (`make pnr-report`). Every net is routed, the
detailed router reports no DRC violation, and setup and hold slack are
positive at both corners with the parasitics of the routed layout. Cells
include the tap cells and the buffers of the timing repair, area includes
the macros, slack is in ns.

| unit | configuration | cells | macros | area (um2) | setup slow | setup fast | hold slow | hold fast | DRC | open nets |
|---|---|---|---|---|---|---|---|---|---|---|
| `gr_llr` \* | payload | 21,001 | 0 | 286,265 | +4.323 | +8.234 | +0.460 | +0.021 | 0 | 0 |
| `gr_bnd_store` \* | payload | 7,257 | 2 | 198,292 | +0.192 | +3.696 | +0.358 | +0.021 | 0 | 0 |
| `gr_ilv_agen` \* | payload | 4,157 | 0 | 40,951 | +2.821 | +7.639 | +0.409 | +0.161 | 0 | 0 |
| `gr_crc_combine` | payload | 4,193 | 0 | 44,260 | +3.523 | +7.884 | +0.534 | +0.174 | 0 | 0 |
| `gr_apb_regs` \* | payload | 6,332 | 0 | 92,912 | +1.129 | +4.105 | +0.257 | +0.096 | 0 | 0 |
| `gr_job_setup` \* | payload | 14,172 | 0 | 186,829 | +6.373 | +9.042 | +0.474 | +0.017 | 0 | 0 |
| `gr_dma_desc` \* | gateway | 3,063 | 0 | 46,683 | +3.820 | +5.123 | +0.222 | +0.159 | 0 | 0 |
| `gr_dma_rd_port` | gateway | 389 | 0 | 3,925 | +4.057 | +5.236 | +0.316 | +0.073 | 0 | 0 |
| `gr_dma_wr_port` \* | gateway | 1,379 | 0 | 15,205 | +3.773 | +5.122 | +0.299 | +0.060 | 0 | 0 |
| `gr_dma_status` | gateway | 2,528 | 0 | 40,530 | +4.807 | +5.507 | +0.257 | +0.040 | 0 | 0 |

The units marked \* were laid out with pins one track apart, the setting
before the last change to the configuration. They routed clean, and the
change only adds space between pins, but they have not been run again.

Units that went through placement, clock tree synthesis and global routing
with positive slack at both corners, but whose detailed routing was not
finished for this release (`make pnr-report PNR_STAGE=grt`, known issues):

| unit | configuration | cells | macros | area (um2) | setup slow | setup fast | hold slow | hold fast | detailed routing |
|---|---|---|---|---|---|---|---|---|---|
| `gr_fwd_proc` | payload | 25,632 | 0 | 269,487 | +3.525 | +5.578 | +0.363 | +0.205 | stopped in pass 2, 17,260 violations after pass 1 |
| `gr_bwd_proc` | payload | 22,600 | 0 | 246,323 | +2.021 | +6.962 | +0.204 | +0.204 | stopped in pass 3, 9,083 violations after pass 2 |
| `gr_iter_ctrl` | payload | 8,473 | 0 | 125,573 | +4.318 | +5.298 | +0.100 | +0.103 | 63 violations left from pass 5 on |
| `gr_out_stage` | payload | 7,487 | 0 | 113,941 | +1.649 | +7.019 | +0.048 | +0.100 | 53 violations left from pass 6 on |
| `gr_encoder` | payload | 8,342 | 4 | 492,294 | +6.217 | +8.782 | +0.223 | +0.206 | not finished |
| `gr_dma_slots` | gateway | 23,174 | 0 | 260,210 | +1.465 | +4.100 | +0.372 | +0.210 | stopped in pass 4, 5,756 violations after pass 3 |
| `gr_depuncture` | payload | 23,115 | 0 | 324,565 | +1.822 | +4.392 | +0.426 | +0.200 | not run |
| `gr_dma_wr` | gateway | 35,487 | 0 | 547,978 | +2.308 | +5.527 | +0.553 | +0.215 | not run |

The figures of `gr_depuncture` and `gr_dma_wr` come from an earlier run with
pins one track apart, and the RTL of both units has not changed since. With
pins two tracks apart, `gr_depuncture` stops in the hold repair after clock
tree synthesis at the resizer's limit of 20 % added buffers.

`gr_siso_ctrl` stops in global routing with congestion (known issues). After
clock tree synthesis, with placement parasitics, it has +2.773 ns setup and
+0.199 ns hold at the slow corner and +5.010 ns and +0.200 ns at the fast
corner (`make pnr-slack TOP=gr_siso_ctrl SLACK_STAGE=cts`). The other units
of `PNR_UNITS` and `PNR_GATEWAY_UNITS` have no figures (known issues).

## Known issues

- Of the 31 units of `PNR_UNITS` and `PNR_GATEWAY_UNITS`, 10 went through
  the whole flow clean (README, Layout), so "every net routed, no router
  DRC violation" holds for those 10 only. This is the second attempt at the
  layout, and the best figures of the other units are those in the Layout
  section.
- With pins one track apart, the router left violations that it never
  removed next to the clock pin, whose non-default rule asks for wider
  spacing. With pins two tracks apart those units routed clean
  (`gr_crc_combine`, `gr_dma_rd_port`, `gr_dma_status`). `gr_iter_ctrl`
  and `gr_out_stage` still keep 63 and 53 violations, all between Metal3
  pins at the right edge of the die and VDD, at the pitch of the power
  rails. A run of `gr_out_stage` with a block power grid that has no core
  ring (so no via stacks next to the pins) routed with no violation, but
  ended with -0.006 ns hold at the fast corner, so that grid is not in
  `syn/flow/pdn.tcl` yet, and the units in the first table were laid out
  with the ring.
- Detailed routing of `gr_fwd_proc`, `gr_bwd_proc` and `gr_dma_slots` was
  stopped for time in its second to fourth pass, with the violation count
  still falling (17,260, 9,083 and 5,756). On this machine, shared by
  several layouts, a unit of 20,000 to 25,000 cells needs more than three
  hours of detailed routing on two threads. `gr_encoder` was still routing
  when this release was cut.
- `gr_siso_ctrl` stops in global routing with congestion. Its eight
  RM_IHPSG13_1P_64x64 macros are 784 um wide and 64 um tall, and the macro
  placer stacks them in one column, so the nets to their pins crowd the
  channels between them (an overflow of 34 in an earlier run at 30 %
  utilization). Wider channels on a taller die (a halo of 60 um above and
  below each macro, aspect ratio 1.25, 30 %) moved the overflow to the
  vertical layers (1,207). A macro placement by hand or
  fewer, squarer buffer macros would be the next step. The setup path
  through the branch metrics that failed in the previous layout is gone,
  since the branch metric units now take the half's mode from flops.
- `gr_depuncture` stops in the hold repair with pins two tracks apart, at
  the resizer's limit of 20 % added buffers (its figures are from the run
  with pins one track apart).
- Not laid out in this release: `gr_ext_mem`, `gr_ctx_queue`,
  `gr_input_mem` and `gr_dma_rd` (whose RTL changed), and the gateway
  configuration of the shared units (`gr_apb_regs`, `gr_job_setup`,
  `gr_depuncture`, `gr_input_mem`, `gr_iter_ctrl`, `gr_crc_combine`,
  `gr_dec_mem`, `gr_out_stage`).
- No build has been laid out whole or hierarchically. The glue at the
  levels that hold windows (the window level, 363 cells, `gr_ctc_core`'s own
  boundary exchange and command logic, `gr_ctc_engine`) is not laid out
  alone, and the paths between units are covered by the SDC's port budgets
  (30 % of the cycle on each side), not timed.
- The full-size synthesis figures of both builds come from the RTL before
  this release's last three changes: the branch metric mode flops in
  `gr_siso_ctrl` (two flops a window), the single job register of
  `gr_dma_rd` and the R beat moving from `gr_dma_rd_port` to `gr_dma`.
- The accuracy margin (0.036 dB) is within the statistical noise of 1,000
  frames a point. The loss comes from the sub-window and window-edge
  initialization one iteration late, not from the number formats.
