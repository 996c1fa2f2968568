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

## Features

- Payload build (`gr_ctc_payload`): 8 SISO windows, AXI4-Stream soft input
  (eight 8-bit values a beat), decoded bits and re-encoded codeword on
  AXI4-Stream, APB4 control, interrupt.
- Per job: N = 16 to 4,096 couples, ARP parameters P0 to P3, a puncture mask
  of 1 to 32 positions, 1 to 16 iterations, max-log-MAP or log-MAP,
  extrinsic scale in sixteenths, CRC-16 or CRC-32 stop test, early stop on
  hard-decision agreement, 1 to W windows, optional re-encoding.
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
| `rtl/` | RTL, file list `payload.f`, lint wrappers and waivers in `rtl/lint/` |
| `dv/model/` | NumPy reference model (`gr_model`), floating-point decoder, model tests, accuracy run |
| `dv/units/` | unit testbenches (cocotb on Verilator) |
| `dv/top/` | top-level testbench of the payload build |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration check, flow configuration and constraints, ACS timing setup |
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
| `make lint` | Verilator `-Wall` and slang on the payload build at W = 1 and W = 8 |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make test` | model tests, unit tests and top-level tests on fixed seeds |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line and branch coverage over the test suite |
| `make mutants` | the mutant table run against its tests |
| `make accuracy` | accuracy of the bit-exact model against the floating-point decoder |
| `make timing-acs` | ACS and traceback loops synthesized and timed alone at the slow corner |
| `make synth`, `make pnr` | OpenROAD flow for `TOP` (default `gr_ctc_payload`) |

CI (`.ci/run`) runs `make lint elab test formal coverage mutants`, about 15
minutes on 8 cores.

## Measured results

| figure | result | requirement | measured by |
|---|---|---|---|
| throughput, payload build, N = 2,048, 6 iterations | 70.9 Mbit/s (3,697 cycles a job) | at least 50 Mbit/s | `make test` (`dv/top/test_top_w8.py`) |
| latency, payload build, N = 48, 8 iterations, stop test never passing | 633 cycles | at most 1,000 cycles | `make test` (`dv/top/test_top_w8.py`) |
| gap to floating-point log-MAP at 1% FER, rate 1/2, N = 424, 1,000 frames a point | 0.214 dB (1.654 dB against 1.440 dB) | at most 0.25 dB | `make accuracy` |
| ACS loop alone, slow corner, log-MAP | 8.51 ns logic delay | 14.6 ns | `make timing-acs` |
| traceback loop alone, slow corner | 4.80 ns | 14.6 ns | `make timing-acs` |
| encoder, N = 2,048 | 4,106 cycles a job (63.8 Mbit/s) | at least 50 Mbit/s | `make test` (`dv/units/test_encoder.py`) |
| line and branch coverage of `rtl/` over the unit and top-level tests | 99.5% lines, 98.3% branches, 16 of 16 cover points | 90% lines and branches | `make coverage` |
| SymbiYosys proofs (permutation, exactly-once writes, stall bound) | 14 of 14 tasks pass, bounded tasks at the depths in `doc/verification.rst` | every task passes | `make formal` |
| mutants | 28 of 30 killed, 1 proved equivalent by eqy, 1 waived with its reason | at most two waived | `make mutants` |
| SISO window alone, payload configuration, synthesis | 254,700 cells, 3.13 mm2 | none stated | `make synth TOP=gr_siso_window` |

## Known issues

- The gateway build (`gr_ctc_gateway` with the AXI4 DMA and descriptor
  ring) is not built yet. Its interface is specified, and the design review
  cases R9, S2 and S5 have no test yet.
- Timing of the whole design has not been closed. `make synth` and
  `make pnr` have not been run on either build. The ACS loop meets its
  budget alone (`make timing-acs`), but a placed window at W = 16 (Yosys and
  ABC at the slow corner, OpenROAD placement and sizing, ideal clock, no
  clock uncertainty) closed the ACS loop with only 0.008 ns of slack at
  15.6 ns. That run used a local script that is not part of the project.
- The SISO window is large: 254,700 cells at synthesis in the payload
  configuration, so the payload build with 8 windows is past two million
  cells. The ACS arrays are built for speed (about 18,800 cells each) and
  the sub-window buffers, difference-metric memory and boundary store are
  in flops. Neither has been traded for area yet.
- The accuracy margin (0.036 dB) is within the statistical noise of 1,000
  frames a point. The loss comes from the sub-window and window-edge
  initialization one iteration late, not from the number formats.
