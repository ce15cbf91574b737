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
- 4 KiB stream packets both ways at 91 percent of line rate (`pair_stream_x16`), stream segments that close on an idle timeout (`stream_pause`);
- CRC-32 on both flit halves checked against zlib on every transmitted flit, go-back-N replay with NAK, replay timer and sequence wrap (`retry_fer` at 1e-3 and 1e-2, `seq_wrap_replay`, `retry_sparse`, `nak_standby`), framing after a zeroed type byte or a false flit start, and crossing NAKs (`frame_slip`, `frame_false_start`, `nak_cross`), a retrain after eight judged CRC errors in a row or eight timeouts without progress, with nothing lost (`retry_burst`, `retry_ack_loss`), ACK-only control flits (`ack_only`), recovery from a lost credit update (`credit_update_lost`);
- lane repair under traffic: a lane that dies is found by the retrain and replaced by a spare at x16 (`lane_repair` with lanes 6, 0 and 15), a second failure takes the second spare and a third falls back to x8 (`lane_repair_multi`);
- run-time width change by drain and resume, both directions on their own and together, a replay that crosses the width LM, a lane failing in the middle of a change, and the width policy narrowing to x8 and x4 under light load (`width_cross`, `width_both`, `width_replay_lm`, `width_fail`, `width_policy`);
- transmit STANDBY per direction with every wake cause of the specification, and SLEEP and OFF through the Q-Channel with the partner's agreement over the sideband, started from either die (`pm_residency`, `wake_causes`, `wake_same_cycle`, `qchan_traffic`, `qchan_traffic_off`, `qchan_sleep_both`, `qchan_off_both`, `qchan_replay`, `qchan_replay_accept`, `qchan_remote_wake`, `qchan_partner_busy`, `qchan_stalled_sink`);
- a reset of either clock domain of either die in mid-traffic, during training and during SLEEP, with SLVERR for the transactions the link lost and cut stream packets closed at the partner (`reset_link_a`, `reset_aux_a`, `reset_link_b`, `reset_aux_b`, `reset_train`, `reset_sleep`), and TRAIN written on the partner before and after the LINK_DOWN frame of such a reset arrives (`train_linkdown_race`);
- the register map, the header in `sw/` checked against it over DPI-C, remote register access, the error status with a fatal protocol error taking the link down, and the counters (`reg_access`, `reg_header`, `reg_remote`, `reg_errors`, `reg_counters`, `reg_counters_mixed`, `reg_counters_lane`).

Every unit also has a self-checking unit test, the retry protocol is model-checked in Murphi, and FIFOs, credits, the parser limit, replay-entry freeing, the sideband's alternating bit and the Q-Channel handshake have SymbiYosys proofs.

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
| 1 KiB AXI4 write bursts | 88 % | 90.1 %, also 90.1 % with the width policy on | `make test TEST=wr_throughput SEED=1`, `SEED=2` |
| AR accepted to AR issued beyond the PHY delay, idle gaps of 40 to 4,000 cycles | 24 cycles | 21 at every gap, also with the width policy on | `make test TEST=ar_latency SEED=1`, `SEED=2` |
| 64-byte reads, 128 outstanding, idle round trip at s_axi of 130 cycles | 85 % | 83.3 % (87.7 % with a 4-cycle far memory) | `make test TEST=rd_throughput SEED=1` |
| the same with the width policy on, and at x8 | none | 83.3 % (87.7 %), and at x8 42.8 % of 64 bytes per cycle (44.1 %) | rows `rd_throughput` 2 `+WPOL` and 1 `+WIDTH=8` of `make test` |
| credit loop on an idle reverse link at x16 | 64 cycles | 27.9 mean, 28 worst, peak 11 rows held (ST) | `make test TEST=credit_loop SEED=1` |
| goodput at a flit error rate of 1e-3 | 90 % of error-free | 98.2 %, 8 and 6 replays | `make test TEST=retry_fer SEED=4 FER=1e-3` |
| goodput at a flit error rate of 1e-2 | none | 80.3 to 83.8 % over seeds 1 to 6, no retrain | `make test TEST=retry_fer SEED=4 FER=1e-2` |
| cycles in STANDBY or deeper at 5 % load | 80 % | 86.5 % (A), 90.2 % (B) | `make test TEST=pm_residency SEED=2 LOAD=5` |
| the same at 1 % and 20 % load | none | 97.3 and 98.0 %, 55.1 and 71.1 % | `make test TEST=pm_residency SEED=2 LOAD=1`, `LOAD=20` |
| exposed STANDBY wake beyond the PHY wake time (single beat, single AR) | 16 cycles | 2 cycles at worst over 8 wakes | `make test TEST=pm_residency SEED=2 LOAD=5` |
| width policy | x8 and x4 under light load | x8 at 21.8 % load, x4 at 5.0 %, held at 32.1 % and 12.8 %, back to x16 207 cycles into a backlog | `make test TEST=width_policy SEED=1` |
| training to ACTIVE | 20,000 cycles | about 12,700 cycles | `make test TEST=bringup_x16 SEED=1` |
| top-level and unit tests | | 163 rows: 157 passed and 6 known-fail in the `.ci/run` of the commit before the last; the last commit made `reset_link_a` (two rows) and `reset_aux_a` hold their cut packet open, and those rows and the three that CI reported fixed were run again on their own and pass, so 160 pass and 3 are known-fail (listed below) | `make test` |
| line and branch coverage per unit | 90 % | 94.2 % (cd_trn branches) at worst, every cover point of the test plan reached, from the same `.ci/run` | `make coverage` |
| Murphi models | | 7 runs pass, up to 5.6 million states (not run again after the CRC change, which the models do not describe) | `make model` |
| formal proofs | | 25 passed, 0 failed | `make formal` |
| planted faults | | 25 killed, 4 proved equivalent by committed Yosys scripts, 1 waived (30 rows) | `make mutants` |
| worst setup slack of cd_top at 480 MHz, WC | 0 ps | 91.0 ps on `lclk`, 3,472.5 ps on `aclk`, no failing endpoint (444,343 cells), from the RTL before the shared message builder, the chained CRC and the other changes listed in doc/synthesis.rst; not run again | `make synth` |
| worst setup slack per unit | 0 ps | every unit positive, cd_upk lowest at 74.9 ps (doc/synthesis.rst) | `make synth UNIT=<unit>` |
| cells per unit, for a layout of its own | about 60,000 | cd_upk 118,404, cd_axs 78,078, cd_stm 72,954 and cd_pck 61,416 above it; cd_lan 58,919, cd_axm 56,971, cd_rtx 42,407 and the others below | `make synth UNIT=<unit>` (the synthesis step of `make gate UNIT=<unit>` for the figures of this round) |
| layout, routed with no DRC and positive setup and hold at WC and BC | | cd_pwr, cd_crd, cd_sbd, cd_reg, cd_trn; cd_axm's second run (before this round's RTL) passed clock tree synthesis but had not finished routing when these results were written | `make pnr UNIT=<unit>` |
| netlist from X, control outputs known after reset | | pass on all twelve units: cd_pck, cd_axs, cd_axm, cd_stm, cd_rtx, cd_upk and cd_pwr from the final RTL; cd_sbd, cd_crd, cd_trn and cd_reg after their last change; cd_lan unchanged since its pass | `make gate UNIT=<unit>` |

## Known issues

A known-fail test stays in `dv/tests/list.txt` and does not fail `make test`.

- `rd_throughput`: 83.3 % against 85 %, after two attempts in this round (78.0 % with dense message beats and the next message's first beat taken beside a last beat, 83.3 % once ARs no longer hold a flit back). The packer is no longer the limit: with a 4-cycle far memory the same test reaches 87.7 %. At the 130-cycle round trip the link from B to A is busy in nearly every cycle, but some of its flits close before they are full while no R message is staged, and about one in 25 is a control flit. The round trip under load grows to about 154 cycles, and 128 outstanding reads then cover only 83.3 %.
- Unit size: cd_upk has 119,798 cells, above the roughly 60,000 that one layout run can take on a 24 GB machine. A third attempt moved the link table into a RAM and replaced the six 192-way lookups by a busy mask, which gave 104,019 cells but missed 480 MHz by 468 ps (the read address of the link RAM drives all 27 tiles), so it was not taken. doc/synthesis.rst gives where the cells go.
- Unit size after the shared message builder: its beat queue (eight 512-bit entries, popped twice in a cycle) adds about 20,000 cells to each of cd_axs, cd_stm and cd_axm, and cd_pck grew to 61,838 cells with its 32-slot buffer written up to eight slots a cycle. cd_axs (about 79,000 with the read-count RAM), cd_stm (72,954) and cd_pck are above the 60,000 of one layout run. A shallower queue was not tried.
- The dense message beats, the next-message beat and the control-flit hold change the interface between the sources, cd_pck and cd_rtx. They have not had the design review that the requirements ask for architecture changes.
- The raw flit source of cd_stm still sends its header in a beat of its own, so a stream of raw flits enters cd_pck at 3.4 slots a cycle.
- `model_cases` seeds 1 and 5 (`replay_cut_by_ack`), after two attempts: the stimulus does not reach the case, and the test fails saying so. B's NAK is held back on the lanes by up to 12 cycles, but A's replay still starts at least 39 idle beats after its flits and no replay is cut short. Seed 1 runs every case in turn.
- Layout: only the small units and cd_axm were laid out, and cd_axm from the RTL before this round's changes (31,231 cells, now 56,971). cd_pck, cd_rtx, cd_lan, cd_stm, cd_axs and cd_upk were not laid out, and neither were the small units again after their changes.
- The control-flit hold of cd_rtx waits at most 32 cycles for the data flit of a message that cd_pck has started. The bound is the design's own, and no top-level test stalls a source inside a message.
- A PWR_REQ that cannot reach the sideband (the partner's auxiliary domain held in reset) now ends in a deny after four times QACCEPT from when it was queued. No test holds the sideband that long.
- Errors after the eighth in a row at a receiver may go uncounted in CD_CRC_ERRS, because the specification does not say when a receiver's retrain request ends data mode. `reg_counters_lane` allows for it.
- A receiver that missed a width LM discards every flit until the replay goes back to the old width, and a receiver whose ACK of the LM was lost takes one CRC error and a NAK when the LM is replayed at the old width.
- With `CD_PWR_CFG.IDLE` at its reset value (16), bursty light load never narrows the link, because an idle time returns it to x16 and restarts the window (Width policy). `width_policy` raises IDLE.
- `cd_ram_1r1w` gives read data for the cycle after the read only, as the ASAP7 register files do. `+RAM_SCRAMBLE` makes the RAM models load noise in every cycle without a read, and the list has unit and top-level rows with it. Only those rows run with it.
- No testbench contains cd_trn on its own. The TRAIN and LINK_DOWN race is tested at the top level only (`train_linkdown_race`).
- The exclusive tests with XMON_EN set are directed. The reference model does not judge an exclusive outcome while other writes to the same lines are in flight, so there is no random test with XMON_EN set.
- Coverage counts Verilator's statement blocks and branch arms rather than every source line, and `cd_top.v` is excluded whole.
- The equivalence proof of m21 fixes the queue's width in its script instead of reading it from the product.
- The top-level test on the `cd_top` netlist has not been run, and `make gate` has not been run on `cd_top`.
- `make model` (about 13 minutes) is not run by `.ci/run`. The Murphi model of the link is run in smaller configurations because the full one exceeds five minutes; doc/retry_model.rst says what each leaves out.
