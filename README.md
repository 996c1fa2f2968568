# Glenrock-CTC

Glenrock-CTC is a run-time-configurable double-binary circular turbo decoder
in SystemVerilog. It decodes the 8-state circular recursive systematic code
with an almost-regular permutation of period 4 for bursts of 16 to 4,096
couples, with up to 16 parallel log-MAP SISO windows that use the radix-2x2
traceback organization of "Low-Power Traceback MAP Decoding for Double-Binary
Convolutional Turbo Decoder" (Sections III and IV). It runs on one 64 MHz
clock and targets IHP SG13G2. This is version 1.0, which the ID register
reports (0x47520100).

The repository also holds two companion blocks, each usable alone and
sharing only the generic wrappers with the decoder: a multi-carrier TDMA
burst demodulator with timing and carrier recovery (`gr_tdma_demod`) and a
QC-LDPC decoder with run-time codes for the forward link (`gr_ldpc_dec`).
Each is described in its own section below (TDMA burst demodulator, QC-LDPC
decoder).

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
| `sw/` | register headers `gr_ctc_regs.h` (decoder), `gr_dmd_regs.h` (demodulator) and `gr_ldpc_regs.h` (LDPC decoder) |
| `rtl/demod/`, `dv/demod/`, `doc/demod/` | the demodulator's RTL, tests and model, and specification |
| `rtl/ldpc/`, `dv/ldpc/`, `doc/ldpc/` | the LDPC decoder's RTL, tests and model, and specification |
| `dv/tests/cases/` | test inputs that the project writes itself (the LDPC reference codes) |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, Verible and the OpenROAD flow with the IHP SG13G2 PDK
(`FLOW_HOME`, `PDK_ROOT`). Python packages: cocotb 2.1.0, cocotbext-axi
0.1.28, cocotbext-apb 1.1.0, pytest 9.2.0, pytest-xdist 3.8.0 and NumPy
2.4.6. `.ci/run` installs them and runs the CI targets.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the payload build at W = 1 and W = 8, the gateway build at W = 16, the demodulator at 16 and 2 carriers and the LDPC decoder at 96 and 13 lanes |
| `make elab` | Yosys elaboration of the same builds, fails on latches, loops, undriven or multiply driven nets |
| `make test` | model tests, unit tests and top-level tests on fixed seeds |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line and branch coverage over the test suite, by block |
| `make test-coverage` | every test of `make test` in one pass built with coverage, failing on a failing test or a coverage figure below target (CI) |
| `make mutants` | the mutant tables of the decoder, the demodulator and the LDPC decoder run against their tests |
| `make accuracy` | accuracy of the bit-exact model against the floating-point decoder |
| `make timing-acs` | ACS and traceback loops synthesized and timed alone at the slow corner |
| `make synth` | OpenROAD flow synthesis of `TOP` (default `gr_ctc_payload`, `FLIST=rtl/gateway.f` for the gateway), with run time and peak memory |
| `make synth-timing` | setup timing of the synthesized `TOP` at the slow corner, before placement |
| `make area` | hierarchical synthesis of `TOP` (default `gr_siso_window`), cells, area, flops and RAM bits by unit |
| `make pnr` | OpenROAD flow layout of the unit `TOP` from an empty flow folder, with the payload configuration, the gateway configuration with `UNIT_CFG=gateway FLIST=rtl/gateway.f`, or a demodulator unit with `UNIT_CFG=demod FLIST=rtl/demod/demod.f`; `FLOW_TARGET=grt` stops after global routing |
| `make pnr-units` | layout of every unit of both builds and of the demodulator (`PNR_UNITS`, `PNR_GATEWAY_UNITS`, `PNR_DEMOD_UNITS`), then `make pnr-report` |
| `make pnr-report` | commit, cells, area, slack by corner, DRC count and open nets of every unit of the three lists, from the flow's reports; fails on a missing or unreadable report, on any violation and on a run whose tree differed from its commit |
| `make pnr-slack` | slack by corner of the finished layout of `TOP`, or with `SLACK_STAGE=cts` of its placement after clock tree synthesis |
| `make gate` | synthesizes `TOP` at one window (the demodulator at two carriers) and runs one top-level test on the netlist in Icarus, starting from X |
| `make lint-demod`, `make elab-demod` | lint and elaboration of the demodulator alone (both are also part of `make lint` and `make elab`) |
| `make accuracy-demod`, `make loss-budget-demod` | accuracy figures and loss budget of the demodulator's bit-exact model, outside CI |
| `make lint-ldpc`, `make elab-ldpc` | lint and elaboration of the LDPC decoder alone (both are also part of `make lint` and `make elab`) |
| `make accuracy-ldpc` | accuracy of the LDPC decoder's bit-exact model against a floating-point layered sum-product decoder, outside CI |

CI (`.ci/run`) runs `make lint`, `make elab`, `make test-coverage` and
`make mutants` in turn, with `make formal` beside them from the start, over
every block in the tree, and prints the wall and CPU time of each stage.
`make test-coverage` is the only simulation pass. Every test of `make test`
runs once, built with coverage and assertions on, and that run gives both
the test verdict and the coverage figures. The simulations and mutants run
at a lower priority than the proofs, whose limits are wall-clock limits.
The mutant rows of all tables run in one pool and share compiled objects
through ccache.

The last `.ci/run`, on a clean clone of main (f4f7f0f) with an empty HOME
on an 8-core machine, passed in 36 minutes of wall time and 221 minutes of
CPU time (user plus system, 13,283 s). A synthesis of the gateway build ran
beside it throughout. By stage:

| stage | wall | CPU | result |
|---|---|---|---|
| `make lint` | 70 s | 56 s | passed |
| `make elab` | 246 s | 245 s | passed |
| `make test-coverage` | 842 s | 5,509 s | 538 tests passed, coverage met in all three blocks |
| `make formal` (beside the others) | 375 s | 1,525 s | 29 of 29 tasks passed |
| `make mutants` | 979 s | 5,948 s | 98 rows, every survivor proved equivalent or waived |

That misses the aim of 30 minutes and 200 minutes of CPU time, and on a
2-core machine the run would take at least 111 minutes, close to CI's limit
of 120 (Known issues).

## Measured results

| figure | result | requirement | measured by |
|---|---|---|---|
| throughput, gateway build, N = 2,048, 6 iterations, W_job = 16, read latency 32 cycles | 120.6 Mbit/s (2,173 cycles a job) | at least 100 Mbit/s | `make test` (`dv/top/test_gw_perf.py`) |
| throughput, payload build, N = 2,048, 6 iterations | 70.7 Mbit/s (3,709 cycles a job) | at least 50 Mbit/s | `make test` (`dv/top/test_top_w8.py`) |
| latency, gateway build, N = 48, 8 iterations, W_job = 16, CRC stop test never passing, last input read beat to last decoded write beat | 585 cycles | at most 1,000 cycles | `make test` (`dv/top/test_gw_perf.py`) |
| latency, payload build, N = 48, 8 iterations, W_job = 8, CRC stop test never passing | 649 cycles | at most 1,000 cycles | `make test` (`dv/top/test_top_w8.py`) |
| gap to floating-point log-MAP at 1% FER, rate 1/2, N = 424, 1,000 frames a point, bit-exact model of both builds | 0.214 dB (1.654 dB against 1.440 dB) | at most 0.25 dB | `make accuracy` |
| encoder, N = 2,048 | 4,106 cycles a job (63.8 Mbit/s) | at least 50 Mbit/s | `make test` (`dv/units/test_encoder.py`) |
| ACS loop alone, slow corner, log-MAP | 8.51 ns logic delay | 14.6 ns | `make timing-acs` |
| traceback loop alone, slow corner | 4.43 ns | 14.6 ns | `make timing-acs` |
| SISO window, payload configuration, synthesis | 80,040 cells, 1.50 mm2 | at most 120,000 cells | `make area` (synthesis of `gr_siso_window` by unit) |
| payload build, W = 8, synthesis, commit f682126 | 765,352 cells (137 SRAM macros), 18.45 mm2; 47 min wall on a loaded machine, 2.2 GB peak | none stated | `make synth` |
| gateway build, W = 16, synthesis, commit bfb77f1 | 1,584,341 cells (261 SRAM macros), 35.86 mm2; 53 min wall on a machine loaded by `.ci/run`, 4.6 GB peak | none stated | `make synth TOP=gr_ctc_gateway FLIST=rtl/gateway.f` |
| setup slack before placement, slow corner, payload build, commit f682126 | +3.23 ns worst (APB read path), 0 of 96,429 endpoints failing, no net taken as ideal | no negative slack | `make synth-timing` |
| setup slack before placement, slow corner, gateway build, commit bfb77f1 | +3.66 ns worst (APB read path), 0 of 188,770 endpoints failing, no net taken as ideal | no negative slack | `make synth-timing TOP=gr_ctc_gateway FLIST=rtl/gateway.f` |
| layout by unit, both builds | 16 of 31 units pass with the current flow, each with every net routed, no DRC violation and positive setup and hold slack at both corners; the others listed with their best figures (README, Layout; known issues) | every net routed, no DRC, no negative slack at either corner | `make pnr-units`, `make pnr-report` (README, Layout) |
| netlist of the payload build at one window (143,440 cells, 36 macros), from X in Icarus | control outputs known at each of the first four edges after reset; one job (N = 48, 2 iterations) decoded as the model predicts; 713 cycles in 78 s | known after reset, one top-level test passes | `make gate` |
| netlist of the gateway build at one window (199,978 cells, 32 macros, commit bfb77f1), from X in Icarus | control outputs known at each of the first four edges after reset; one job through the descriptor ring decoded as the model predicts; 650 cycles in 62 s | known after reset, one top-level test passes | `make gate TOP=gr_ctc_gateway FLIST=rtl/gateway.f` |
| line and branch coverage of `rtl/` over the unit and top-level tests of both builds | 99.5% lines, 98.5% branches, 16 of 16 cover points | 90% lines and branches | `make coverage` (`make test-coverage` in CI) |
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
eight windows (`gr_ext_mem`). The demodulator's units (`PNR_DEMOD_UNITS`)
use the same configuration and SDC in the flow variant `demod`. The plan
and the matched filter are laid out at the small build (two carriers, 16-bit
counter), the acquisition and the tracker as their units, and the rest at
16 carriers. `make pnr-units` runs every unit, `make pnr TOP=<unit>` one of
them (with `UNIT_CFG=gateway FLIST=rtl/gateway.f` for the gateway
configuration, `UNIT_CFG=demod FLIST=rtl/demod/demod.f` for the
demodulator) from an empty flow folder, and `make pnr-report` prints the
table below from the flow's reports. The report fails on a
missing report, a line it cannot read, any violation, and a run whose tree
differed from its commit.

The clock is 15.625 ns, with 0.25 ns setup and 0.05 ns hold uncertainty.
Every input and output has a maximum delay of 30 % of the cycle. The
neighbour of a unit is a register on the same balanced clock tree, so the
port delays are counted from the clock at one of the unit's own flops
(`-reference_pin`), which after clock tree synthesis includes the insertion
delay that the neighbour sees as well. Against that edge an input changes no
earlier than 0.1 ns (the fastest clock-to-Q, 0.12 ns for `sg13g2_dfrbp_1` at
the fast corner), and an output must not change before the edge itself,
because the neighbour's flops need no hold time beyond the uncertainty. The
SDC has no false paths, multicycle paths or other exceptions.

These settings differ from the platform's, each with its reason in its file
under `syn/flow/`:

- Routing tracks follow the technology LEF (0.42 um on the horizontal
  layers, 0.48 um on Metal2 and Metal4) and start at the core origin.
- The power grid is a block grid without a core ring (Metal1 rails, TopMetal1
  and TopMetal2 stripes as the block's power pins), so no ring via stack
  sits beside the Metal3 pins at the die edge.
- Pins sit two tracks apart, for the wider spacing of the clock pin's
  non-default rule.
- Global routing takes 40 % off Metal2 and 30 % off Metal3 (the platform
  takes 5 %), so long nets go up to Metal4 and Metal5 instead of crowding
  the cell pins.
- Hold is repaired to 0.2 ns in every unit, and the resizer may add up to
  40 % buffers for it (20 % by default), since every flop-to-flop path
  without logic needs one at that margin.
- The units that are mostly macros run at 20 % utilization, `gr_iter_ctrl`
  (2,448 ports) at 30 %, and `gr_fwd_proc`, `gr_bwd_proc` and
  `gr_dma_slots` at 30 % with a placement density of 0.45.
- In `gr_ctx_queue` every input port path into a data pin of its FIFO
  macros gets a delay cell (`sg13g2_dlygate4sd3_1`) before global routing,
  which later repairs keep. The macros' hold time is 0.84 ns to 0.97 ns at
  the slow corner, and routing took up to 0.42 ns of the slack on these
  paths after the repair.
- `gr_siso_ctrl` has a fixed die, and `syn/flow/macros_columns.tcl`
  places its eight RM_IHPSG13_1P_64x64 macros in two columns of four, back
  to back in pairs, so that every pin edge faces one of three logic
  channels and no macro sits at the die edge. Vertical gaps of 55 um beside
  each column and 110 um between them carry the nets between channels.
  With them global routing ends with no overflow (Metal3 at 46 %), where
  columns flush with the core edge congested.

### Routing time

Routing was slow because the IHP platform's own track script puts the
horizontal layers on a 0.48 um pitch and Metal2 and Metal4 on 0.42 um, the
reverse of the technology LEF. A 3.78 um row is then not a whole number of
horizontal tracks, nor a 0.48 um site a whole number of vertical ones, so a
cell master meets the tracks at up to 56 different offsets. The router
analyses pin access once for every master, orientation and offset (its
unique instances), at 0.5 s to 0.8 s of CPU time each, and does so twice,
in global and in detailed routing. The flow's own `gcd` design shows the
same on this platform, with 297 unique instances among 399.
`syn/flow/make_tracks.tcl` lays the tracks on the LEF pitches from the core
origin, which the floorplan puts on the site and row grid, so every master
has one offset.

We ran `gcd` and `gr_crc_combine` with both track scripts, with two threads
each, on a machine loaded by other jobs (load average 9 to 24 on 8 cores).
Times are wall clock from the flow's logs.

| design | tracks | instances | unique instances | global routing | pin access before detailed routing | detailed routing, pin access included | whole flow |
|---|---|---|---|---|---|---|---|
| gcd | platform | 399 | 297 | 77 s | 98 s | 237 s | 341 s |
| gcd | LEF | 398 | 41 | 17 s | 14 s | 96 s | 138 s |
| gr_crc_combine | platform | 4,160 | 738 | 296 s | 253 s | ended after two passes, at 780 s (1,988 and 1,021 violations) | not finished |
| gr_crc_combine | LEF | 4,161 | 52 | 79 s | 49 s | 757 s, four passes (1,000 violations after the first) | 985 s |

The first pass of detailed routing also starts with half the violations.
What remains is the router's own time, about three minutes a pass for
4,000 cells on two threads under that load. `gr_iter_ctrl` (9,477 cells)
took 47 minutes in all, 38 of them in detailed routing, of which about 16
went to two rounds of antenna repair, each followed by an incremental
route.

### Results

Units laid out with this flow (`make pnr-report`, which lists every unit of
`PNR_UNITS`, `PNR_GATEWAY_UNITS` and `PNR_DEMOD_UNITS`). A unit passes when every net is routed,
the detailed router reports no DRC violation, and setup and hold slack are
positive at both corners with the parasitics of the routed layout. The commit
is the one the layout ran on. Cells include the tap cells and the buffers of
the timing repair, area includes the macros, slack is in ns.

| unit | config | commit | cells | macros | area um2 | setup slow | setup fast | hold slow | hold fast | DRC | open nets | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| gr_siso_ctrl | payload | 362ff8c | 19,850 | 8 | 670,924 | +2.866 | +4.764 | +0.029 | +0.043 | 0 | 0 | pass |
| gr_bnd_store | payload | e91911a | 7,063 | 2 | 194,273 | +0.785 | +3.939 | +0.058 | +0.054 | 0 | 0 | pass |
| gr_bwd_proc | payload |  |  |  |  |  |  |  |  |  |  | FAIL (5_2_route.json: missing) |
| gr_fwd_proc | payload |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_llr | payload | 8445d30 | 20,454 | 0 | 277,458 | +3.795 | +7.975 | +0.290 | +0.162 | 0 | 0 | pass |
| gr_ilv_agen | payload | e91911a | 4,154 | 0 | 40,855 | +2.626 | +7.538 | +0.478 | +0.187 | 0 | 0 | pass |
| gr_iter_ctrl | payload | 9590f4f | 9,477 | 0 | 141,833 | +5.185 | +5.678 | +0.341 | +0.146 | 0 | 0 | pass |
| gr_crc_combine | payload | dedd707 | 4,161 | 0 | 43,742 | +3.606 | +7.911 | +0.484 | +0.196 | 0 | 0 | pass |
| gr_ext_mem | payload |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_apb_regs | payload | 3c410e7 | 6,314 | 0 | 92,558 | +1.153 | +4.113 | +0.392 | +0.185 | 0 | 0 | pass |
| gr_ctx_queue | payload | b344264 | 8,814 | 5 | 587,058 | +1.398 | +4.185 | +0.001 | -0.025 | 0 | 0 | FAIL |
| gr_job_setup | payload |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_depuncture | payload |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_input_mem | payload |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_out_stage | payload | dbba793 | 8,218 | 0 | 125,627 | +2.130 | +7.345 | +0.394 | +0.148 | 0 | 0 | pass |
| gr_encoder | payload |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_apb_regs | gateway | 3c410e7 | 6,942 | 0 | 102,067 | +1.019 | +4.039 | +0.394 | +0.180 | 0 | 0 | pass |
| gr_job_setup | gateway |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_depuncture | gateway |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_input_mem | gateway |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_iter_ctrl | gateway |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_crc_combine | gateway | e91911a | 5,048 | 0 | 50,925 | +3.575 | +7.891 | +0.510 | +0.191 | 0 | 0 | pass |
| gr_dec_mem | gateway | dbba793 | 4,570 | 16 | 964,314 | +5.687 | +8.636 | +0.415 | +0.164 | 0 | 0 | pass |
| gr_out_stage | gateway | dbba793 | 8,218 | 0 | 125,627 | +2.130 | +7.345 | +0.394 | +0.148 | 0 | 0 | pass |
| gr_dma_desc | gateway | bfb77f1 | 3,116 | 0 | 47,759 | +4.089 | +5.259 | +0.407 | +0.180 | 0 | 0 | pass |
| gr_dma_rd | gateway |  |  |  |  |  |  |  |  |  |  | FAIL (5_2_route.json: missing) |
| gr_dma_wr | gateway |  |  |  |  |  |  |  |  |  |  | FAIL (5_2_route.json: missing) |
| gr_dma_status | gateway | 3c410e7 | 2,740 | 0 | 43,992 | +5.319 | +5.714 | +0.379 | +0.184 | 0 | 0 | pass |
| gr_dma_slots | gateway |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_dma_rd_port | gateway | 3c410e7 | 390 | 0 | 3,941 | +4.065 | +5.239 | +0.419 | +0.188 | 0 | 0 | pass |
| gr_dma_wr_port | gateway | 3c410e7 | 1,401 | 0 | 15,555 | +3.757 | +5.118 | +0.427 | +0.188 | 0 | 0 | pass |
| gr_dmd_regs | demod |  |  |  |  |  |  |  |  |  |  | FAIL (5_2_route.json: missing) |
| gr_dmd_plan | demod |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_dmd_mf | demod |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_dmd_buf | demod |  |  |  |  |  |  |  |  |  |  | FAIL (5_2_route.json: missing) |
| gr_dmd_acq_corr | demod |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_dmd_acq_peak | demod |  |  |  |  |  |  |  |  |  |  | FAIL (5_2_route.json: missing) |
| gr_dmd_acq_est | demod |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_dmd_acq_noise | demod | e91911a | 7,012 | 0 | 91,504 | +4.106 | +8.097 | +0.379 | +0.183 | 0 | 0 | pass |
| gr_dmd_track_sched | demod |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_dmd_track_interp | demod |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_dmd_track_nco | demod | dbba793 | 1,458 | 0 | 13,488 | +4.559 | +8.281 | +0.694 | +0.313 | 0 | 0 | pass |
| gr_dmd_track_timing | demod |  |  |  |  |  |  |  |  |  |  | FAIL (5_2_route.json: missing) |
| gr_dmd_track_carrier | demod |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |
| gr_dmd_demap | demod |  |  |  |  |  |  |  |  |  |  | FAIL (no layout) |

Sixteen of the decoder's 31 units and two of the demodulator's 14 pass
(`make pnr-report`, which fails while any unit of the three lists lacks a
clean layout). The decoder's RTL is the same at every commit of the table
(3c410e7 to bfb77f1) except in `gr_dma_desc`, whose row ran on bfb77f1, the
first commit of its current RTL. The rows of commits before 9590f4f ran
with the platform's routing tracks and were not run again with the LEF
tracks of that commit, which change the wiring but not the netlist.
`gr_dma_desc` ran with the LEF tracks. `gr_siso_ctrl` ran on
commit 362ff8c with the macro script before its generalization to one or
two columns; for its eight macros the generalized script computes the same
positions (by reading its arithmetic, not by a new run). Units marked
missing were ended for time, not reached, or stopped on a figure that
detailed routing cannot mend (`gr_dmd_regs` in global routing,
`gr_dmd_track_timing` on its setup slack after global routing). The known
issues of each block give their best figures. `gr_out_stage` reads its
configuration only in an assertion, so its netlist and figures are the same
in both configurations.

## Known issues

- `.ci/run` takes 36 minutes of wall time and 221 minutes of CPU time on 8
  cores with the three blocks (Use), against an aim of 30 minutes and 200
  minutes of CPU time. On a 2-core machine it would take at least 111
  minutes, close to CI's limit of 120, and the proofs' wall-clock limits
  would then be at risk. The simulation pass (5,509 s of CPU, of which the
  Verilator builds of the gateway at 16 and 2 windows and the payload at 8
  windows take a large share) and the mutants (5,948 s) are the bulk.
  Sharing objects between mutant rows gains little for the top-level
  builds, because Verilator inlines the units into the top, so one changed
  line changes most of the generated files.
- Of the 31 units of `PNR_UNITS` and `PNR_GATEWAY_UNITS`, 16 pass
  with the current flow (Layout table), so `make pnr` meets the release
  requirement for those only, and `make pnr-report` fails on the others.
  With the LEF tracks we ran `gr_crc_combine`, `gr_iter_ctrl`,
  `gr_ctx_queue` (twice) and `gr_llr`, with two threads each on a machine
  loaded by other jobs, and `gr_dma_desc` (gateway) with four threads. The
  other units were not run again for time, so their figures below come
  from the platform's tracks, with which units of
  1,400 to 8,200 cells took 32 to 95 minutes each (Layout, Routing time).
- Ended in detailed routing for time, with their figures after global
  routing (`make pnr-report PNR_STAGE=grt`):
  - `gr_dma_rd` (gateway, commit e91911a): 32,910 cells, no overflow,
    +3.574 ns and +5.571 ns setup, +0.423 ns and +0.206 ns hold; 14,434
    violations after the first pass of detailed routing, which took 51
    minutes of CPU time.
  - `gr_dma_wr` (gateway, commit e91911a): 35,239 cells, no overflow,
    +3.249 ns and +5.514 ns setup, +0.465 ns and +0.200 ns hold; ended in
    the first pass.
- `gr_ctx_queue` (payload) fails on hold after two attempts with the LEF
  tracks, each routed with no DRC violation and no open net. Its FIFO's
  RM_IHPSG13_2P_256x32 macros have a hold time of up to 0.46 ns at the
  fast corner and 1.12 ns at the slow corner, and between global routing
  and the routed layout the hold slack into their pins fell by up to
  0.42 ns, more than the 0.2 ns margin of the repair.
  - Commit dedd707, delay cells on the 127 port paths into the macros with
    less than 0.6 ns of hold slack after clock tree synthesis: -0.027 ns at
    the slow corner from `push_ctx_i[16]` to `A_DIN[24]`, a port path
    above that threshold (+0.393 ns after global routing), +0.016 ns at
    the fast corner, and +1.756 ns and +4.338 ns setup.
  - Commit b344264, delay cells on all 135 port paths into the macros:
    +0.001 ns at the slow corner and -0.025 ns at the fast corner, now on
    the paths from the FIFO's pointer registers (`read_ptr_q`,
    `write_ptr_q`) to the address pins of one macro, with +1.398 ns and
    +4.185 ns setup.
  - Not tried: delay cells on the register paths into the macros as well,
    or a delay chain with a sharper output edge than `sg13g2_dlygate4sd3_1`,
    whose slow edge raises the macros' hold time on its own pin.
- The units below were not laid out with the current flow, and their best
  figures come from the flow before the port model and power grid changed,
  so they name no current layout:
  - `gr_fwd_proc`: +3.525 ns setup and +0.205 ns hold after global
    routing, 17,260 violations after the first pass of detailed routing.
  - `gr_bwd_proc`: +2.021 ns and +0.204 ns, 9,083 violations after the
    second pass.
  - `gr_dma_slots`: +1.465 ns and +0.210 ns, 5,756 violations after the
    third pass. A run to global routing on the RTL before the slot table
    change showed no overflow, with Metal2 and Metal3 at 24 % and 26 % and
    Metal4 and Metal5 below 0.4 %, so the global router did not see the
    crowding that the detailed router met. That led to the new global
    routing settings.
  - `gr_encoder`: +6.217 ns and +0.206 ns after global routing, detailed
    routing not finished.
  - `gr_depuncture`: +1.822 ns and +0.200 ns after global routing with
    pins one track apart. With pins two tracks apart it stopped at the
    resizer's 20 % buffer limit.
  - `gr_llr` and `gr_job_setup` routed clean with the flow before the
    change (commit f682126), with fast-corner hold slack between +0.017 ns
    and +0.174 ns. `gr_llr` has since passed with the LEF tracks (Layout
    table).
  - Never laid out: `gr_ext_mem`, `gr_input_mem`, and the gateway
    configuration of `gr_job_setup`, `gr_depuncture`, `gr_input_mem` and
    `gr_iter_ctrl`.
- `gr_siso_ctrl` and `gr_bnd_store` pass with thin hold slack (+0.029 ns
  and +0.043 ns, +0.058 ns and +0.054 ns), below the 0.2 ns the resizer
  repairs to at placement. Detailed routing of `gr_siso_ctrl` needed seven
  passes (6,961 violations after the first) and 92 minutes.
- The port delays count from the clock at the first flop that the SDC
  finds in the unit. Its insertion delay differs from that of the other
  flops by the skew of the unit's own tree (0.27 ns to 0.38 ns at the fast
  corner in `gr_out_stage`), and only the 0.05 ns hold uncertainty covers
  that difference for the ports. In a chip the neighbour sits on the chip's
  tree, not on the unit's.
- At the 0.2 ns hold margin the resizer adds many buffers, 1,427 in
  `gr_out_stage` (23 % of its instances). Before the repair, 405 of its
  endpoints under the margin were on flop-to-flop paths without logic and
  736 on ports that go straight to or from a flop, since the fastest
  clock-to-Q (0.12 ns) is below the margin. The resizer's limit is 40 %
  for every unit.
- Every proof task has a wall-clock limit of its own, 900 s and 3,600 s
  for `agen order_w1_n72` (verification plan, Formal proofs), which holds
  on a 2-core machine that runs the proofs beside the simulations. A limit
  past is a failure, not a pass, so a machine loaded by other heavy jobs
  can still fail the proofs. In the last CI run, under a load average of
  about 20 with the CI at nice 10, twelve tasks passed the shorter limits
  they had then (300 s to 780 s), and those limits were raised to 900 s.
- No build has been laid out whole or hierarchically. The glue at the
  levels that hold windows (the window level, 363 cells, `gr_ctc_core`'s own
  boundary exchange and command logic, `gr_ctc_engine`) is not laid out
  alone, because each of these levels holds windows or the whole core and
  is past 40,000 cells. The paths between units are covered by the SDC's
  port budgets (30 % of the cycle on each side for setup, the clock-to-Q
  model for hold), not timed.
- The payload build's synthesis and setup timing ran on commit f682126.
  No RTL of the payload build has changed since, and the SDC's maximum
  delays, which are all that the setup timing uses on an ideal clock, are
  the same, so those figures stand. The gateway build's synthesis and
  setup timing ran on commit bfb77f1, whose RTL is the current one.
- The accuracy margin (0.036 dB) is within the statistical noise of 1,000
  frames a point. The loss comes from the sub-window and window-edge
  initialization one iteration late, not from the number formats.
- The DMA read proof assumes that a beat of an aborted job, left in the
  input reader's output register, is taken before its slot is allocated
  again, and that a slot is never reallocated while the loader requests
  it. By reading the loader we find that it takes such a beat in the
  abort's own cycle (its TREADY in the idle state does not depend on the
  abort) or drains it, but no proof or directed test covers the case.

## TDMA burst demodulator

The demodulator (`gr_tdma_demod`, package `gr_dmd_pkg`) is a companion block
that can be used alone. It takes the channelized samples of up to 16
carriers of a multi-frequency TDMA return link on one AXI4-Stream input,
finds each planned burst by its preamble, recovers its timing, frequency,
phase and amplitude, and delivers 8-bit soft values per coded bit in the
decoder's sign convention and lane order, tagged per burst. It shares only
the generic wrappers (`gr_fifo`, `gr_ram_1p`, `gr_ram_2p`, `gr_rr_arb`,
`gr_rst_sync`) with the decoder. Its ID register reads 0x47440100.

```
                 APB4 --> gr_dmd_regs (settings, plan push, status FIFO, counters, irq)
                                |  ^
                                v  | statuses
  s_axis_sample --> input --> gr_dmd_plan (counters, queues, burst life, statuses)
  {Q, I}, TID,      register     |        |  requests  ^ results      | start, abort
  TUSER marker         |         |        v            |              v
                       +--> gr_dmd_mf --> gr_dmd_buf --> gr_dmd_acq   gr_dmd_track --> gr_dmd_demap --> m_axis_soft
                            33 taps,      512-sample     correlation,  Farrow, Gardner,   max-log,      64-bit, TKEEP,
                            per-carrier   ring a         peak, CORDIC, PI loops, NCO,     packing,      TID, TUSER
                            delay lines   carrier        noise floor   phase loop         output FIFO   {start, tag}
```

### Features

- 1 to 16 carriers (build parameter), each enabled at run time, up to one
  sample a cycle in aggregate and one sample of a carrier every 8 cycles,
  any mix of rates, 2 samples a symbol, clock offsets of +-100 ppm.
- Bursts of 16 to 64 preamble symbols (four preambles in a table) and 32 to
  8,192 data symbols, QPSK, 8PSK or 16QAM with Gray mapping, per burst.
- A plan of 4 pending entries a carrier, pushed through APB with a 32-bit
  start index on a free-running per-carrier sample counter, superframe
  markers latched per carrier, half-range comparisons across the counter's
  wrap.
- 33-tap run-time matched filter, segmented preamble correlation over
  windows of up to +-16 symbols, a metric of segment energies and
  neighbouring segment products on correlations rounded to 12 bits,
  detection against a per-carrier noise floor, fractional timing,
  frequency, phase and amplitude estimates.
- Tracking of one symbol of one carrier a visit with cubic interpolation,
  Gardner timing loop and a data-aided then decision-directed phase loop,
  with a soft QPSK reference and a limited 8PSK phase error (PHASE_LOOP
  SOFT and LIMIT).
- Max-log soft values scaled in sixteenths, packed eight to a beat per
  carrier, one TLAST per started burst, statuses in TLAST order with the
  estimates, counters by outcome, interrupt.

The specification is in `doc/demod/`: `algorithm.rst`, `interface.rst`,
`microarchitecture.rst`, `design_review.rst` (review rows D1 to D7 with their
tests) and `verification.rst`. The register header is `sw/gr_dmd_regs.h`.
RTL is in `rtl/demod/` (file list `demod.f`, lint wrapper in
`rtl/demod/lint/`), tests and model in `dv/demod/`.

### Use

`make lint`, `make elab`, `make test`, `make formal`, `make coverage` and
`make mutants` cover the demodulator beside the decoder. `make lint-demod`
and `make elab-demod` check it alone at 16 carriers with a 32-bit counter and
at the small build of the tests (two carriers, 16-bit counter).
`make accuracy-demod` runs the accuracy figures on the bit-exact model (about
30 minutes on 2 workers, outside CI), and `make accuracy-demod
ACCURACY_DEMOD_ARGS=--quick` a short run that judges nothing.
`make loss-budget-demod` prints the loss budget of the algorithm
specification (each acquisition estimate replaced by its true value, each
loop held), and `make gate TOP=gr_tdma_demod FLIST=rtl/demod/demod.f` runs
the netlist of the two-carrier build in Icarus.

### Measured results

| figure | result | requirement | measured by |
|---|---|---|---|
| throughput: 16 carriers at 4 Msample/s each, back-to-back bursts of 32 preamble and 224 data symbols, 8-symbol guards, windows of +-8 symbols, mixed modulations, aligned starts, no back-pressure | 64 of 64 bursts DETECTED, no OVERRUN, TREADY never low | every burst DETECTED, no OVERRUN, TREADY never low | `make test` (`dv/demod/top/test_dmd_perf.py` throughput, 16 carriers) |
| latency under that load, last input sample to TLAST beat | 345 cycles worst, 296.5 mean | at most 1,000 cycles | `make test` (`test_dmd_perf.py` throughput) |
| latency, one carrier at 8 Msample/s, 256 symbols, 32-symbol preamble, +-8 window | 201 cycles worst of 3 bursts | at most 400 cycles | `make test` (`test_dmd_perf.py` latency) |
| acquisition, first read to result, P = 64, H = 16 | 135 cycles | at most 136 cycles | `make test` (`dv/demod/units/test_acq.py` budget) |
| missed bursts, Es/N0 = 1 dB, P = 32, H = 8, THRESHOLD 1,152, NOISE_SHIFT 10, a burst found more than one sample off its start counted as missed | 3e-4 over 10,000 bursts (3 below the threshold, none off its start), as with the full-width metric | at most 1e-3 | `make accuracy-demod` |
| false detections over 10,000 noise-only windows, same threshold | 5e-4, as with the full-width metric | at most 1e-3 | `make accuracy-demod` |
| uncoded BER loss at 1e-2, 1,024-symbol bursts | QPSK 0.12 dB, 8PSK 0.34 dB, 16QAM 0.37 dB | at most 0.3, 0.5 and 0.8 dB | `make accuracy-demod` |
| coded FER, rate 1/2, N = 424, QPSK, against ideally synchronized soft values | ideal receiver 1 % at 1.52 dB, demodulator above 1 % up to 5.0 dB (FER 0.477 at 2.0 dB, 0.037 at 5.0 dB; gap more than 3.48 dB) | within 0.5 dB | `make accuracy-demod` |
| synthesis of `gr_tdma_demod`, 16 carriers, hierarchical | 1,106,744 cells (32 SRAM macros), 17.61 mm2, 55,894 flops; 34 min wall on a loaded machine, 3.9 GB peak | none stated | `make area TOP=gr_tdma_demod FLIST=rtl/demod/demod.f` |
| synthesis of the acquisition engine `gr_dmd_acq` alone, hierarchical | 365,100 cells, 4.00 mm2, 10,415 flops, of which 235,573 cells in the correlator; with the full-width metric 631,348 cells, 6.30 mm2 and 501,842 cells in the correlator | none stated | `make area TOP=gr_dmd_acq FLIST=rtl/demod/demod.f` |
| synthesis of the correlator `gr_dmd_acq_corr` alone | 235,938 cells, 2.28 mm2, 6,810 flops; with the full-width metric 495,422 cells, 4.53 mm2, 7,340 flops | none stated | `make area TOP=gr_dmd_acq_corr FLIST=rtl/demod/demod.f` |
| setup slack before placement, slow corner | +3.12 ns worst (correlator of the acquisition), 0 of 65,390 endpoints failing, no net taken as ideal | no negative slack | `make synth-timing TOP=gr_tdma_demod FLOW_RESULTS=build/flow/gr_tdma_demod/results/ihp-sg13g2/gr_tdma_demod/area` |
| netlist of the two-carrier build with a 16-bit counter (916,008 cells, 10 macros), from X in Icarus | control outputs (PREADY, PSLVERR, irq, both TREADY and TVALID) known at each of the first four edges after reset; one QPSK burst (32 preamble and 32 data symbols) demodulated as the model predicts, status, 8 beats and counters; 2,443 cycles in 542 s | known after reset, one top-level test passes | `make gate TOP=gr_tdma_demod FLIST=rtl/demod/demod.f` |
| layout by unit, 14 units of `PNR_DEMOD_UNITS` | 2 of 14 pass (every net routed, no DRC violation, positive setup and hold slack at both corners); the others listed with their best figures (README, Layout; known issues) | every net routed, no DRC, no negative slack at either corner | `make pnr-units`, `make pnr-report` (README, Layout) |
| line and branch coverage of `rtl/demod` | 97.9 % lines, 96.9 % branches, 8 of 8 cover points | 90 % lines and branches | `make coverage` (`make test-coverage` in CI) |
| mutants, the demodulator's own table of 30 rows (`dv/demod/mutants/table.csv`, deliberate test bugs) | 27 killed, 2 equivalent (DM19 proved by eqy, DM24 proved by eqy at 16 carriers only), 1 waived with its reason (DM17) | at most two waived | `make mutants` |
| SymbiYosys proofs of the demodulator: tracker scheduler spacing, starts and progress at 3 carriers; demapper order, beats, one TLAST and one close a burst at 2 carriers with free symbol values and LLR scales; plan status order, one status an entry, start of the oldest entry, one close a start, at two carriers of two entries | 6 of 6 tasks pass: spacing unbounded (abc pdr), demapper order bounded at depth 16, plan order bounded at depth 22, three cover tasks | every task passes | `make formal` (suites `dmd_sched`, `dmd_demap`, `dmd_plan`) |

The accuracy figures come from `make accuracy-demod` (seed 2026, 2 workers)
with the recommended loop settings (TIMING_LOOP 3, 13, PHASE_LOOP 8, 15 with
LIMIT 96 and SOFT 4). The detection and bit error figures are from runs of
those parts alone on the metric of rounded correlations
(`ACCURACY_DEMOD_ARGS="--parts detect"` and `"--parts ber"`, 83 s and about
3 minutes). The script judges only a run of all parts, so such a run ends
with NOT JUDGED and a nonzero status, and each part prints its own verdict.
The coded figures are from the earlier run of all parts (1,887 s), whose
metric used the full-width correlations. They were not measured again. The
rounding moves the timing and amplitude estimates only slightly (the bit
error losses moved by 0.01 dB at most), so the coded gap of more than 3 dB
stands. The synthesis, timing and gate-level figures of the whole
demodulator also predate the rounding, and the two rows of the engine and
its correlator show its effect. The loss budget of the
algorithm specification (Tracking, Loss budget) comes from `make
loss-budget-demod` at 100 frames a point.

### Known issues

- The coded frame error rate misses its target by more than 3 dB, after a
  second attempt. The loss budget (algorithm specification, Tracking, Loss
  budget) puts the whole loss in the decision-directed phase loop, which
  slips at Es/N0 = 2 dB even when it starts from the true frequency and
  phase, while the same start with the loop held costs 0.01 dB. The soft
  QPSK reference lowers the FER at 2 dB from 0.64 to 0.48 but no further.
  A frequency estimate from a 32-symbol preamble is about 1.7e-3 cycle a
  symbol at its Cramer-Rao bound. In the floating-point study even a start
  frequency within 1e-4 rms still lost 1.5 % of the bursts, and an estimate
  that close needs about 200 known symbols. Look-ahead, two-pass and
  frequency-detector schemes did worse (microarchitecture specification,
  Tracker carrier recovery). The target therefore needs a longer preamble,
  pilots or decoder-aided tracking, each a change of the burst format.
- The gain is fixed from the acquisition for the whole burst. The loss
  budget shows no loss from the gain on QPSK or 8PSK, and 16QAM meets its
  target without gain tracking.
- The collision bypass of the ring's read ports is reached only by a
  carrier past the rate limit, which no test drives while a reader is at
  the write position, so its branch stays uncovered. No collision was found
  under legal traffic or across reset (design review D10).
- The plan proof is bounded at depth 22 (abc pdr did not close within
  1,200 s), and progress is not proved. The demapper's cover task keeps the
  symbol values fixed, because with free values it ran past the task limit.
- Up to plan_depth + 1 entries for carriers outside the build can be
  outstanding at once, because such an entry's place is freed when its
  status is picked, before it is posted. Each still gets its CONFIG_ERROR
  status in order.
- The matched filter's data registers without enables cost buffers at
  synthesis: the filter alone grew from 3.14 mm2 to 3.76 mm2 before
  placement, mostly buf_8 and buf_16 cells, for reasons not yet found. In
  the synthesis of the whole demodulator it is 3.27 mm2.
- Of the 14 units of `PNR_DEMOD_UNITS`, two pass (`gr_dmd_acq_noise` and
  `gr_dmd_track_nco`, Layout table) after the second attempt at the
  demodulator's layout. None of them was run with the LEF tracks, for
  time. The others, with their best figures:
  - `gr_dmd_regs`, three floorplans. With the macro placer at 40 % global
    routing overflowed by 77 to 126 over the pin edges of the status
    FIFO's four RM_IHPSG13_2P_256x32 macros (all pins on one long edge,
    only 6 of 368 aligned to the track grid), with +0.088 ns
    setup after clock tree synthesis on the APB read path from `paddr_i`
    to `prdata_o`. At 20 % the first global route had no overflow, but the
    die grew to 1.69 mm a side, the read path failed setup by 0.110 ns
    after repair, and the antenna repair's jumpers and 258 diodes congested
    the incremental route. In one column of two back-to-back pairs
    (`syn/flow/macros_columns.tcl` with one column, a die of 0.9 mm2) the
    overflow was 974: the macros obstruct Metal1 to Metal4 (their LEF), so
    with Metal5 as the top routing layer no vertical wire crosses them and
    every vertical net takes the two side gaps. The configuration is back on the
    macro placer at 40 %. Not tried: a registered read (one APB wait state,
    a change of the interface) or another arrangement of the status FIFO.
  - `gr_dmd_track_timing`: -0.834 ns setup at the slow corner after global
    routing (+3.169 ns at the fast corner, hold +0.475 ns and +0.227 ns),
    on the path from `mu_i` and `integrator_i` through three saturating
    adders to `mu_o` and `carry_o`. The SDC gives a path from port to port
    40 % of the cycle (30 % on each side); in the tracker it runs from
    pipeline register to pipeline register in the whole cycle, which the
    demodulator's synthesis timing meets. Laid out alone it needs an output
    register in the unit (a change of the tracker's pipeline) or a port
    budget for paths through the unit. Its run was stopped in detailed
    routing, and it was not run again, since neither has been decided.
  - `gr_dmd_acq_peak`: 13,350 cells, no overflow, +1.113 ns and +6.748 ns
    setup, +0.423 ns and +0.200 ns hold after global routing; 4,269
    violations at 30 % of the first pass of detailed routing, ended for
    time.
  - `gr_dmd_demap` (41,291 cells at 16 carriers in the demodulator's
    synthesis) passed global routing in the first attempt with no overflow
    (+2.569 ns and +4.605 ns setup, +0.371 ns and +0.202 ns hold) and was
    ended in detailed routing; not run again. `gr_dmd_buf` was ended in
    placement for time; `gr_dmd_plan`, `gr_dmd_track_sched` and
    `gr_dmd_track_carrier` were not reached.
  - The matched filter (140,938 cells at two carriers), the correlator
    (235,938 cells in its own synthesis), the estimator (99,773) and the
    interpolator (76,384) stay past 40,000 cells even at the small build,
    so each needs an RTL split before it can be laid out alone. They were
    not split.

## QC-LDPC decoder

The LDPC decoder (`gr_ldpc_dec`, package `gr_ldpc_pkg`) is the second
companion block and can be used alone. It decodes forward-link codewords of
binary quasi-cyclic LDPC codes whose parity-check matrices are loaded at run
time into a table of eight code slots, with layered min-sum (scale in
sixteenths and offset), two frames in flight and early stop. It takes 8-bit
soft values in the turbo decoder's format and delivers the decoded
information bits. Software drives it like the turbo decoder's payload build
(context push, stream pairing, status FIFO, counters, abort, interrupt). It
shares only the generic wrappers (`gr_fifo`, `gr_ram_2p`, `gr_rst_sync`)
with the other blocks. Its ID register reads 0x474C0100.

```
  s_axis_llr --> gr_ldpc_front (context queue, setup, pairing, column gearbox, input slots 0/1)
                      | job                    ^ input slot reads
                      v                        |
                 gr_ldpc_core: gr_ldpc_sched (2 frame slots, scoreboards, stop test)
                               APP / input slot, messages (gr_ldpc_mem)
                               --> gr_ldpc_qsn (rotate by s) --> gr_ldpc_cnu (Z lanes, Q FIFO)
                               --> gr_ldpc_qsn (rotate back) --> APP, messages, decisions
                      | done                   ^ decision reads
                      v                        |
                 gr_ldpc_out (push order, packing, status) --> m_axis_dec
  APB4 --> gr_ldpc_regs (context push, status FIFO, counters, irq)
           gr_ldpc_code (descriptors, entry RAM, rule checks, job counts per slot)
```

### Features

- Codes of Z x Z circulant blocks: Z from 1 to 96 (build parameter
  `lanes`), up to 32 block columns and 16 layers, 2 to 24 blocks a layer,
  up to 128 blocks a code, 0 to 3 punctured block columns, eight code slots
  loaded through APB with rule checks as the entries arrive, and a job
  count per slot that refuses a write to a code in use.
- Per job: code slot, 1 to 32 iterations, early stop, scale 1 to 16
  sixteenths, offset 0 to 15, 8-bit tag. A 16-entry context queue.
- One nonzero block a cycle, all Z rows in parallel, two frames alternating
  layer by layer with a column scoreboard per frame, so the hardware computes
  exactly the sequential layered algorithm of each frame.
- Early stop after an iteration that satisfies every check and changes no
  hard decision. Frames may finish out of order and leave in push order.
- Two input slots, so a frame loads while two others decode. Three decision
  buffers. Framing errors per job (INPUT_SHORT, INPUT_LONG, INPUT_MISSING),
  CONFIG_ERROR, abort, statuses in push order.

The specification is in `doc/ldpc/`: `algorithm.rst`, `interface.rst`,
`microarchitecture.rst`, `design_review.rst` (review rows L1 to L5 with
their tests) and `verification.rst`. The register header is
`sw/gr_ldpc_regs.h`. RTL is in `rtl/ldpc/` (file list `ldpc.f`, lint
wrapper in `rtl/ldpc/lint/`), tests and model in `dv/ldpc/`, and the
reference codes (rates 1/2, 2/3, 3/4 and 5/6 on 24 block columns at
Z = 96, written by `dv/ldpc/gen/make_codes.py`) in `dv/tests/cases/ldpc/`.

### Use

`make lint`, `make elab`, `make test`, `make coverage`, `make
test-coverage` and `make mutants` cover the LDPC decoder beside the other
blocks. `make lint-ldpc` and `make elab-ldpc` check it alone at 96 lanes
and at 13. Software loads a code with CODE_SEL, CODE_DESC, one CODE_ENTRY
write an entry in layer order and CODE_COMMIT, checks CODE_STATE for VALID,
then pushes jobs with CTX_JOB, CTX_MINSUM and CTX_PUSH and sends each frame
on `s_axis_llr`. The recommended min-sum setting is scale 16 and offset 3
(CTX_MINSUM = 0x0310, algorithm specification, Recommended setting).
`make accuracy-ldpc` runs the accuracy figures on the models (about 10
minutes on 3 workers, outside CI), and `make accuracy-ldpc
ACCURACY_LDPC_ARGS=--quick` a short run that judges nothing.
`python3 dv/ldpc/gen/make_codes.py` writes the reference codes again.

### Measured results

| figure | result | requirement | measured by |
|---|---|---|---|
| throughput, rate-1/2 reference code, Z = 96 (K = 1,152), 8 iterations, early stop off, back-to-back jobs, no back-pressure | 111.0 Mbit/s (664.5 cycles a frame) | at least 90 Mbit/s | `make test` (`dv/ldpc/top/test_ldpc_perf.py` throughput) |
| latency, same code, the job alone, last input beat to last output beat | 1,207 cycles | at most 2,000 cycles | `make test` (`test_ldpc_perf.py` latency) |
| gap of the bit-exact model to the floating-point layered sum-product decoder at 1 % FER, rate-1/2 reference code, BPSK, 8 iterations, 1,000 frames a point, scale 16, offset 3 | 0.09 dB (1.99 dB against 1.90 dB Eb/N0) | at most 0.3 dB | `make accuracy-ldpc` |
| the same for the rate-5/6 reference code | 0.03 dB (3.58 dB against 3.55 dB) | reported only | `make accuracy-ldpc` |
| synthesis of `gr_ldpc_dec`, 96 lanes, hierarchical | 379,980 cells (138 SRAM macros), 17.68 mm2, 25,346 flops: core 348,633 cells and 12.43 mm2 (89 macros), front end 16,084 cells and 4.86 mm2 (48 macros, the input slots), code table 5,713, output stage 5,105, registers 4,441; 13 min wall for `make synth` on a loaded machine, 1.9 GB peak | none stated | `make area TOP=gr_ldpc_dec FLIST=rtl/ldpc/ldpc.f` |
| setup timing before placement, slow corner | -24.44 ns worst, 10,296 of 39,054 endpoints failing, all in or into the check-node lanes, with the one net of more than 1,000 loads (1,444, the layer's scale) taken as ideal | no negative slack | `make synth-timing TOP=gr_ldpc_dec FLIST=rtl/ldpc/ldpc.f` |
| line and branch coverage of `rtl/ldpc` over the block's unit and top-level tests | 99.7 % lines (926 of 929), 99.1 % branches (461 of 465), 7 of 7 cover points | 90 % lines and branches | `make coverage` (`make test-coverage` in CI) |
| mutants | 28 of 30 killed, LM10 proved equivalent by eqy, LM16 waived with its reason (`dv/ldpc/mutants/table.csv`, deliberate test bugs) | at most two waived | `make mutants` |

### Known issues

- Setup timing before placement fails in the check-node lanes (Measured
  results). The failing paths start at register outputs that drive the
  whole row of 96 lanes without buffers: the tag bits of the read phase
  (`first`, 979 loads), the valid bit (903), the layer's scale and offset
  when its state is queued (962 to 1,444) and the read pointer of the
  finished-layer queue (765). With every net of more than 500 loads taken
  as ideal (`make synth-timing TOP=gr_ldpc_dec FLIST=rtl/ldpc/ldpc.f
  TIMING_BROADCAST_LIMIT=500`) the worst path is -4.02 ns, from that read pointer through the
  write phase to `wr_app_o`, of which 11.1 ns is the delay of unbuffered
  fanout. The lanes need their lane-wide controls replicated in registers
  by groups of lanes (and the write phase perhaps one more stage) before the
  block can be laid out. The first synthesis had a 9.3 ns path through the
  write phase's multiply, which moved to the queueing of each layer's state.
- The LDPC decoder has not been laid out, and none of its units is in the
  lists of `make pnr-units`.
- The plan's proofs (rotation network for every Z and shift, no read of a
  column between the read and the write-back of the same frame's earlier
  layer, every issued entry written back exactly once, statuses in push
  order one a job) are not written yet. Each of these properties is a
  concurrent assertion in the RTL and holds in every simulation, and the
  rotation network's unit test runs every Z and shift at 8, 13 and 96
  lanes.
- Most memories sit on two-port macros of 256 words that hold 32 or 64
  (the input slots 48 macros for 49,152 bits, the APP memory 30, the Q FIFO
  35). The input slots are never read and written at once, so single-port
  64-word macros would serve them. Not changed.
- An abort while the front end holds a start-of-frame beat for the head
  job is tested for statuses only. `abort_at_head_start` does not compare
  CNT_DISCARDED or FRAME_DISCARDED, so how the pairing rules judge the held
  beat after the abort is not checked.
- Mutant LM16 (a gearbox flag left set by an abort) is waived, because the
  flag is read only while a frame loads and every start clears it, and eqy
  cannot match the differing register.
