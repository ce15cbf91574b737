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

These work in the top-level tests named after them (two dies through lane models, with every unit's bound checker active):

- training over the sideband at x16, x8 and x4, with lane reversal, four words of skew and a dead lane (`bringup_x16`, `bringup_x8`, `bringup_x4`, `bringup_rev_skew_dead`), reaching ACTIVE in about 12,700 link cycles;
- AXI4 reads and writes end to end with AXI4-Stream packets and raw flits in the same run (`axi_basic`, `random_mixed` seeds 1 to 8, with and without the width policy, every side field compared), exclusive accesses passed through to the far memory or answered by cd_axm, across a retrain and a link loss (`axi_exclusive_pass`, `axi_exclusive_xmon`), 1 KiB write bursts at line rate (`wr_throughput`), RREADY or BREADY held low without blocking the other response (`rready_block`, `bready_block`);
- 4 KiB stream packets both ways at 91 percent of line rate (`pair_stream_x16`), stream segments that close on an idle timeout (`stream_pause`), 256-byte raw flits both ways at 88.2 percent (`raw_throughput`), and lent stream credits kept through a reclaim for another class while the stream runs (`reclaim_streaming`);
- CRC-32 on both flit halves checked against zlib on every transmitted flit, go-back-N replay with NAK, replay timer and sequence wrap (`retry_fer` at 1e-3 and 1e-2, `seq_wrap_replay`, `retry_sparse`, `nak_standby`), framing after a zeroed type byte or a false flit start, and crossing NAKs (`frame_slip`, `frame_false_start`, `nak_cross`), a retrain after eight judged CRC errors in a row or eight timeouts without progress, with nothing lost (`retry_burst`, `retry_ack_loss`), ACK-only control flits (`ack_only`), recovery from a lost credit update (`credit_update_lost`);
- lane repair under traffic: a lane that dies is found by the retrain and replaced by a spare at x16 (`lane_repair` with lanes 6, 0 and 15), a second failure takes the second spare and a third falls back to x8 (`lane_repair_multi`);
- run-time width change by drain and resume, both directions on their own and together, a replay that crosses the width LM, a lane failing in the middle of a change, and the width policy narrowing to x8 and x4 under light load (`width_cross`, `width_both`, `width_replay_lm`, `width_fail`, `width_policy`);
- transmit STANDBY per direction with every wake cause of the specification, and SLEEP and OFF through the Q-Channel with the partner's agreement over the sideband, started from either die (`pm_residency`, `wake_causes`, `wake_same_cycle`, `qchan_traffic`, `qchan_traffic_off`, `qchan_sleep_both`, `qchan_off_both`, `qchan_replay`, `qchan_replay_accept`, `qchan_remote_wake`, `qchan_partner_busy`, `qchan_stalled_sink`);
- a reset of either clock domain of either die in mid-traffic, during training and during SLEEP, with SLVERR for the transactions the link lost and cut stream packets closed at the partner (`reset_link_a`, `reset_aux_a`, `reset_link_b`, `reset_aux_b`, `reset_train`, `reset_sleep`), and TRAIN written on the partner before and after the LINK_DOWN frame of such a reset arrives (`train_linkdown_race`);
- the register map, the header in `sw/` checked against it over DPI-C, remote register access, the error status with a fatal protocol error taking the link down, and the counters (`reg_access`, `reg_header`, `reg_remote`, `reg_errors`, `reg_counters`, `reg_counters_mixed`, `reg_counters_lane`).

Every unit also has a self-checking unit test, the retry protocol is model-checked in Murphi, and FIFOs, credits, the parser limit, replay-entry freeing, the sideband's alternating bit, the Q-Channel handshake and the write queue bound of the cd_upk parser have SymbiYosys proofs.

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
make mutants     # the 46 planted faults of dv/mutants/table.tsv, each on a copy
make coverage    # line, branch and cover-point figures of the last make test
make synth UNIT=cd_pck    # ASAP7 synthesis and timing of one unit (cd_top without UNIT)
make pnr UNIT=cd_pwr      # layout of one unit
make gate UNIT=cd_pwr     # the synthesized netlist from X in Icarus, control outputs known after reset
```

`.ci/run` installs what is missing and runs `make lint`, `make mutants`, `make formal`, `make test`, `make coverage` and `make elab`; all outputs go to `build/`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/include` | localparam files for flits, messages and registers |
| `rtl/common` | RAM, FIFO, synchronizer, reset synchronizer and clock-gate wrappers, and the segment staging and message builder shared by the sources |
| `rtl/cd_*` | one folder per unit, each with its `.f` list and bound checker |
| `rtl/top` | `cd_top` and the top-level file list |
| `dv/tb` | two-die testbench, bus-functional models, lane models, reference models, lane monitor |
| `dv/unit` | unit testbenches |
| `dv/murphi`, `dv/formal` | Murphi models and SymbiYosys proofs |
| `dv/mutants` | planted-fault table and the Yosys proofs of its equivalent rows |
| `dv/coverage` | coverage exclusions and known misses, each with its reason |
| `dv/gate` | testbench of the gate-level check from X |
| `dv/tests` | test list and test inputs |
| `doc` | specification, microarchitecture, unit notes, design review, verification, retry model, formal, synthesis |
| `syn` | ASAP7 flow configuration and constraints |
| `sw` | C register header |


## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| x16 stream payload, 4 KiB packets both ways | 90 % | 91.0 % A to B, 91.0 % B to A | `make test TEST=pair_stream_x16 SEED=11` |
| x16 raw flit payload, 256-byte flits both ways | 85 % | 88.2 % A to B, 88.2 % B to A (the slot limit of a 17-slot message) | `make test TEST=raw_throughput SEED=1` |
| 1 KiB AXI4 write bursts | 88 % | 90.1 %, also 90.1 % with the width policy on | `make test TEST=wr_throughput SEED=1`, `SEED=2` |
| AR accepted to AR issued beyond the PHY delay, idle gaps of 40 to 4,000 cycles | 24 cycles | 21 at every gap, also with the width policy on | `make test TEST=ar_latency SEED=1`, `SEED=2` |
| 64-byte reads, 128 outstanding, idle round trip at s_axi of 130 cycles | 85 % | 83.4 % (88.0 % with a 4-cycle far memory); B to A 3.83 reads per R message, 14.87 slots per data flit, 25 control flits among 612, loaded round trip 143.9 cycles mean and 215 worst | `make test TEST=rd_throughput SEED=1` |
| the same with the width policy on, and at x8 | none | 83.4 % (88.0 %), and at x8 42.8 % of 64 bytes per cycle (43.9 %) | rows `rd_throughput` 2 `+WPOL` and 1 `+WIDTH=8` of `make test` |
| credit loop on an idle reverse link at x16 | 64 cycles | 27.9 mean, 28 worst, peak 11 rows held (ST) | `make test TEST=credit_loop SEED=1` |
| lent ST rows released while ST streams and the partner reclaims for WR | 0 | 0 in seeds 1, 2 and 7 (seed 7 released 27 ST rows in mid-stream before sources reported `busy`), largest ST gap 53 cycles against a bound of 164 | rows `reclaim_streaming` of `make test` |
| goodput at a flit error rate of 1e-3 | 90 % of error-free | 98.2 %, 8 and 6 replays | `make test TEST=retry_fer SEED=4 FER=1e-3` |
| goodput at a flit error rate of 1e-2 | none | 80.3 to 83.8 % over seeds 1 to 6, no retrain | `make test TEST=retry_fer SEED=4 FER=1e-2` |
| cycles in STANDBY or deeper at 5 % load | 80 % | 86.5 % (A), 90.2 % (B) | `make test TEST=pm_residency SEED=2 LOAD=5` |
| the same at 1 % and 20 % load | none | 97.3 and 98.0 %, 55.1 and 71.1 % | `make test TEST=pm_residency SEED=2 LOAD=1`, `LOAD=20` |
| exposed STANDBY wake beyond the PHY wake time (single beat, single AR) | 16 cycles | 2 cycles at worst over 8 wakes | `make test TEST=pm_residency SEED=2 LOAD=5` |
| width policy | x8 and x4 under light load | x8 at 21.8 % load, x4 at 5.0 %, held at 32.1 % and 12.8 %, back to x16 204 cycles into a backlog | `make test TEST=width_policy SEED=1` |
| training to ACTIVE | 20,000 cycles | about 12,700 cycles | `make test TEST=bringup_x16 SEED=1` |
| top-level and unit tests | | 172 rows: 170 passed and 2 known-fail (listed below). Twelve unit rows of the run (common and cd_pck) found a stale precompiled header from an interrupted build in the same folder and were run again on their own after the folder was cleared, and pass | `make test` |
| line and branch coverage per unit | 90 % | 94.2 % (cd_trn branches) at worst, every cover point of the test plan reached, from the same run | `make coverage` |
| Murphi models | | 7 runs pass, up to 5.6 million states (not run again after the CRC change, which the models do not describe) | `make model` |
| formal proofs | | 26 passed, 0 failed | `make formal` |
| planted faults | | 39 killed, 5 proved equivalent by committed Yosys scripts, 2 waived (46 rows) | `make mutants` |
| worst setup slack of cd_top at 480 MHz, WC | 0 ps | 99.4 ps on `lclk`, 3,403.6 ps on `aclk`, no failing endpoint, 412,717 cells (cd_upk 117,643, cd_lan 61,086, cd_axs 46,366, cd_stm 44,732, cd_rtx 42,523, cd_pck 39,792, cd_axm 23,204, cd_reg 13,879, cd_trn 7,832, cd_crd 5,335, cd_sbd 5,305, cd_pwr 4,045), on the merged tree of this round | `make synth` |
| worst setup slack per unit | 0 ps | every unit positive, cd_upk lowest at 74.9 ps (doc/synthesis.rst) | `make synth UNIT=<unit>` |
| cells per unit, for a layout of its own | about 60,000 | cd_upk 121,916 above it (the synthesis step of `make gate UNIT=cd_upk` on the final RTL, 159.3 ps); cd_lan 58,919, cd_axs 45,135, cd_stm 44,642, cd_rtx 42,236, cd_pck 39,012, cd_axm 23,068 and the small units below | `make synth UNIT=<unit>` |
| layout, routed with no DRC and positive setup and hold at WC and BC | | cd_pwr, cd_crd, cd_sbd, cd_reg, cd_trn from earlier RTL; in this round a cd_rtx run was stopped by the kernel for lack of memory in detailed routing, and cd_axm stopped in global routing with congestion (total overflow 49, at most 4 in one tile) around its 35 RAM macros (doc/synthesis.rst) | `make pnr UNIT=<unit>` |
| netlist from X, control outputs known after reset | | pass on all twelve units; of the units changed in this round, cd_axs, cd_axm, cd_stm, cd_pck, cd_rtx and cd_crd were run again on their final RTL | `make gate UNIT=<unit>` |

## Known issues

A known-fail test stays in `dv/tests/list.txt` and does not fail `make test`.

- `rd_throughput`: 83.4 % against 85 %, missed after two attempts in this round and two before it. The gap at R message boundaries is gone (the R stager starts the next message with four beats left), cd_pck holds a short flit while a class is between two messages, and cd_rtx starts no control flit while a message is under way except for an answer. The link from B to A is now the limit: 14.87 of 15 slots per data flit, 3.83 reads per R message, and 25 control flits among 612, which together leave 83.4 %. With a 4-cycle far memory the test reaches 88.0 %. The control flits left are answers (replies to a starved flag or a NAK) and updates held past the 32-cycle bound; they were not broken down further.
- `width_cross` seed 1 fails on the merged tree of this round: at cycle 26,759 die B starts a control flit with a NAK (type 03) at x16 while not every lane of x16 is in data mode, and the lane monitor then sees data resume without a retrain. Seeds 2 to 8 of the same test, `width_both`, `width_replay_lm` and `width_fail` pass. The cause was not found. It is new in this round. The likely trigger is one of this round's changes: when cd_rtx starts control flits, when cd_pck closes a flit, or how cd_pck selects the slots written ahead of a message, the width LM among them. It was found by reasoning and the flit trace of the failing seed, not by a bisection.
- Unit size: cd_upk has 121,916 cells (118,404 before its RAW reader sent the header beside the first data beat), above the roughly 60,000 that one layout run can take on a 24 GB machine. A redesign in this round (one link lookup from registers, free rows as a mask, unregistered reader beats, a smaller RD ring) reached 92,479 cells at 117.0 ps of slack but lowered `rd_throughput` from 83.3 to 82.0 %, so it was not taken. The parser's staging rows and write queue (3,968 flops) and the eight-slot reader rings hold the unit above the limit; doc/synthesis.rst gives where the cells go.
- Layout: a run of cd_rtx in this round was stopped by the kernel for lack of memory in detailed routing (12 GB at the time) while two top-level testbench builds ran beside it. A run of cd_axm on the final RTL (23,068 cells, 35 RAM macros, 27 of them the builder's slot RAMs) stopped in global routing with congestion, total overflow 49 at an average use of 26.6 percent, so the hot spots sit at the macros. It was not run again with a lower density or wider macro halo. cd_pck, cd_rtx, cd_lan, cd_stm, cd_axs and cd_upk have no layout, and the small units were not laid out again after their changes.
- The packer interface change (one builder for every source, the next-message beat, the control-flit hold) had its design review after it landed; doc/design_review.rst gives the findings PI-1 to PI-3 with their tests.
- The control-flit hold of cd_rtx waits at most 32 cycles for the data flit of a message under way, large credit updates and a starved sender's own poll included. The bound is the design's own, and no top-level test stalls a source inside a message or measures the cost to a loan.
- cd_upk, cd_pck, cd_crd and cd_stm have fewer than four planted faults each, because their files were being rewritten when the table grew.
- A PWR_REQ that cannot reach the sideband (the partner's auxiliary domain held in reset) now ends in a deny after four times QACCEPT from when it was queued. No test holds the sideband that long.
- Errors after the eighth in a row at a receiver may go uncounted in CD_CRC_ERRS, because the specification does not say when a receiver's retrain request ends data mode. `reg_counters_lane` allows for it.
- A receiver that missed a width LM discards every flit until the replay goes back to the old width, and a receiver whose ACK of the LM was lost takes one CRC error and a NAK when the LM is replayed at the old width.
- With `CD_PWR_CFG.IDLE` at its reset value (16), bursty light load never narrows the link, because an idle time returns it to x16 and restarts the window (Width policy). `width_policy` raises IDLE.
- `cd_ram_1r1w` gives read data for the cycle after the read only, as the ASAP7 register files do. `+RAM_SCRAMBLE` makes the RAM models load noise in every cycle without a read, and the list has unit and top-level rows with it. Only those rows run with it.
- No testbench contains cd_trn on its own (the cd_lan unit bench includes it). The TRAIN and LINK_DOWN race is tested at the top level only (`train_linkdown_race`).
- The exclusive tests with XMON_EN set are directed. The reference model does not judge an exclusive outcome while other writes to the same lines are in flight, so there is no random test with XMON_EN set.
- Coverage counts Verilator's statement blocks and branch arms rather than every source line, and `cd_top.v` is excluded whole.
- The top-level test on the `cd_top` netlist has not been run, and `make gate` has not been run on `cd_top`.
- `make model` (about 13 minutes) is not run by `.ci/run`. The Murphi model of the link is run in smaller configurations because the full one exceeds five minutes; doc/retry_model.rst says what each leaves out.
