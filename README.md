# Cordierite-D2D

Cordierite-D2D is a die-to-die adapter for a 16-lane chiplet link with two repair lanes at 480 MHz (32 bits per lane per cycle). It carries AXI4, AXI4-Stream and raw 256-byte flits in CRC-protected, replayed 256-byte flits. The RTL is Verilog-2005 and the testbench is module-based SystemVerilog. The specification is `doc/interface.rst`.

```
 s_axi ---> cd_axs --+                                          +--> cd_axm ---> m_axi
 s_axis/s_flit ---> cd_stm --+--> cd_pck --> cd_rtx --> cd_lan ==> 18 PHY lanes
                                  cd_crd (credits)                 ||
 m_axis/m_flit <--- cd_stm <--+-- cd_upk <-- cd_rtx <-- cd_lan <===+
 s_axi R/B <------- cd_axs <--+
 cd_trn training   cd_pwr power states   cd_sbd sideband   cd_reg APB registers
```

## Features

These work in the top-level tests named after them (two dies through lane models):

- training over the sideband at x16, x8 and x4 (`bringup_x16`, `bringup_x8`, `bringup_x4`), reaching ACTIVE in about 12,700 link cycles;
- AXI4 reads and writes end to end (`axi_basic`), 1 KiB write bursts at line rate (`wr_throughput`), RREADY or BREADY held low without blocking the other response (`rready_block`, `bready_block`);
- CRC-32 on both flit halves checked against zlib on every transmitted flit, go-back-N replay with NAK, replay timer and sequence wrap (`seq_wrap_replay`, `retry_sparse`, `nak_standby`), ACK-only control flits (`ack_only`), recovery from a lost credit update (`credit_update_lost`);
- stream segments that close on an idle timeout (`stream_pause`);
- transmit STANDBY per direction, and SLEEP and OFF through the Q-Channel with the partner's agreement over the sideband (`qchan_traffic`, `qchan_traffic_off`, `qchan_replay`, `qchan_stalled_sink`).

Every unit also has a self-checking unit test, the retry protocol is model-checked in Murphi, and FIFOs, credits and replay-entry freeing have SymbiYosys proofs.

## Running

```
make lint        # Verilator -Wall and slang on every unit and on cd_top
make test        # every test in dv/tests/list.txt, closing with "N passed, N failed"
make elab        # Yosys: no latches, loops, undriven or multiply driven nets
make test TEST=pair_stream_x16 SEED=11
make test TEST=retry_fer SEED=4 FER=1e-3
make test TEST=pm_residency SEED=2 LOAD=5
make test TEST=lane_repair SEED=9 FAIL_LANE=6
make model       # Murphi models of the retry protocol (apt package rumur)
make formal      # SymbiYosys proofs
make mutants     # the 30 planted faults of dv/mutants/table.tsv, each on a copy
make synth UNIT=cd_pck    # ASAP7 synthesis and timing of one unit (cd_top without UNIT)
make pnr UNIT=cd_pwr      # layout of one unit
```

`.ci/run` installs what is missing and runs `make lint`, `make mutants`, `make formal`, `make test` and `make elab`; all outputs go to `build/`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/include` | localparam files for flits, messages and registers |
| `rtl/common` | RAM, FIFO, synchronizer, reset synchronizer and clock-gate wrappers |
| `rtl/cd_*` | one folder per unit, each with its `.f` list and bound checker |
| `rtl/top` | `cd_top` and the top-level file list |
| `dv/tb` | two-die testbench, bus-functional models, lane models, reference models, lane monitor |
| `dv/unit` | unit testbenches |
| `dv/murphi`, `dv/formal` | Murphi models and SymbiYosys proofs |
| `dv/mutants` | planted-fault table |
| `dv/tests` | test list and test inputs |
| `doc` | specification, microarchitecture, unit notes, design review, verification, retry model, formal, synthesis |
| `syn` | ASAP7 flow configuration and constraints |
| `sw` | C register header |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| x16 stream payload, 4 KiB packets both ways | 90 % | B to A 91.0 %, A to B 23.7 % | `make test TEST=pair_stream_x16 SEED=11` |
| 1 KiB AXI4 write bursts | 88 % | 90.1 % | `make test TEST=wr_throughput SEED=1` |
| AR accepted to AR issued beyond the PHY delay, width policy on | 24 cycles | 45 worst, 21 best, 38.1 mean | `make test TEST=ar_latency SEED=1` |
| 64-byte reads, 270 ns far round trip | | 56.3 % of line rate (17.3 GB/s) | `make test TEST=rd_throughput SEED=1` |
| credit loop and peak rows held by one class | | 449 cycles mean, 508 worst, 109 rows (ST) | `make test TEST=credit_loop SEED=1` |
| goodput at a flit error rate of 1e-3 | 90 % of error-free | 96.3 % top level (the drain then fails), 98.1 % in the cd_rtx unit loop | `make test TEST=retry_fer SEED=4 FER=1e-3`, `make test TEST=cd_rtx.loop_fer SEED=4` |
| cycles in STANDBY or deeper at 5 % load | 80 % | 72.6 % (A), 66.1 % (B) | `make test TEST=pm_residency SEED=2 LOAD=5` |
| STANDBY wake beyond the PHY wake time | 16 cycles | 3 cycles in the cd_pwr unit test | `make test TEST=cd_pwr.standby SEED=1` |
| training to ACTIVE | 20,000 cycles | about 12,700 cycles | `make test TEST=bringup_x16 SEED=1` |
| Murphi models | | 5 runs pass, up to 4.3 million states | `make model` |
| formal proofs | | 20 passed, 0 failed | `make formal` |
| planted faults | | 25 killed, 4 proved equivalent, 1 waived | `make mutants` |
| worst setup slack at 480 MHz, WC | 0 ps | cd_top -525; units cd_upk -608, cd_pck -75, cd_lan -10, the others positive | `make synth`, `make synth UNIT=<unit>` |

## Known issues

A known-fail test stays in `dv/tests/list.txt` and does not fail `make test`. The first five issues are data corruption or hangs, so this is not a release.

- `random_mixed` (seeds 1 to 3): write data at the far manager port is shifted by one beat, with a W beat before any AW, in mixed traffic with partial strobes.
- `lane_repair`: after lane 6 dies under traffic the far manager issues W beats with zero strobes and data.
- `reset_link_a`, `reset_aux_a`: AXI transactions outstanding at a reset of one domain of die A do not all complete.
- `retry_fer`, `bringup_rev_skew_dead`: traffic is not drained within 60,000 cycles.
- `pair_stream_x16`: A to B reaches 23.7 % of line rate while B to A reaches 91.0 %.
- `ar_latency`: 45 cycles beyond the PHY delay at worst, against 24, with the width policy on.
- `pm_residency`: 72.6 % and 66.1 % of cycles in STANDBY or deeper, against 80 %. The wake latency it prints is 19 cycles below its own baseline, which cannot be right, so the per-wake target is not yet measured at the top level.
- `width_fail`, `width_cross`: the run-time width change is built through every unit but was never simulated before these tests, and the lane monitor finds CRC errors after a change. The width policy is off at reset (`CD_LINK_CFG.WPOL_EN`), so other tests do not change width.
- `wake_same_cycle`: the dies do not reach STANDBY within the test's 600 idle cycles.
- `model_cases`: the five directed cases from the Murphi model (`dv/tests/cases/model_cases.txt`) are not yet read by the testbench.
- Read throughput with 64-byte reads is 56.3 % of line rate, and the credit loop is about 449 cycles against the 64 planned.
- `cd_top` misses 480 MHz by 525 ps at the slow corner after synthesis, through cd_upk, cd_pck and cd_lan and the clock-gate enable (doc/synthesis.rst gives the paths). Only cd_pwr was placed and routed, and the gate-level check from X was not run.
- The coverage target is not built, and `make model` (about ten minutes) is not run by `.ci/run`.
- At x8 and x4 the first MARKER word after training still uses the previous lane assignment, so a lane above the width carries one MARKER word; the far receiver ignores it, but the unit note says those lanes carry zero.
- The Q-Channel tests pass by their own checks, but only one request in four was accepted in `qchan_traffic` and `qchan_traffic_off` and none in `qchan_replay`.
- The Murphi model of the link is run in three smaller configurations because the full one exceeds five minutes; `doc/retry_model.rst` says what each leaves out.
