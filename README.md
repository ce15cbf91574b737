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

- training over the sideband at x16, x8 and x4, with lane reversal, four words of skew and a dead lane (`bringup_x16`, `bringup_x8`, `bringup_x4`, `bringup_rev_skew_dead`), reaching ACTIVE in about 12,700 link cycles;
- AXI4 reads and writes end to end (`axi_basic`, `random_mixed` seed 2), 1 KiB write bursts at line rate (`wr_throughput`), RREADY or BREADY held low without blocking the other response (`rready_block`, `bready_block`);
- 4 KiB stream packets both ways at 91 percent of line rate (`pair_stream_x16`), stream segments that close on an idle timeout (`stream_pause`);
- CRC-32 on both flit halves checked against zlib on every transmitted flit, go-back-N replay with NAK, replay timer and sequence wrap (`retry_fer`, `seq_wrap_replay`, `retry_sparse`, `nak_standby`), a retrain after eight consecutive CRC errors or eight timeouts without progress, with nothing lost (`retry_burst`, `retry_ack_loss`), ACK-only control flits (`ack_only`), recovery from a lost credit update (`credit_update_lost`);
- lane repair under traffic: a lane that dies is found by the retrain and replaced by a spare at x16 (`lane_repair` with lanes 6, 0 and 15);
- run-time width change with a lane failing in the middle of it (`width_fail`);
- transmit STANDBY per direction with the wake causes of the specification, and SLEEP and OFF through the Q-Channel with the partner's agreement over the sideband (`pm_residency`, `wake_same_cycle`, `qchan_traffic`, `qchan_traffic_off`, `qchan_replay`, `qchan_replay_accept`, `qchan_remote_wake`, `qchan_partner_busy`, `qchan_stalled_sink`);
- a reset of one clock domain of one die in mid-traffic, during training and during SLEEP (`reset_aux_b`, `reset_train`, `reset_sleep`);
- the register map, the header in `sw/` checked against it over DPI-C, remote register access and the counters (`reg_access`, `reg_header`, `reg_remote`, `reg_counters`, `reg_counters_mixed`, `reg_counters_fer`).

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
| `dv/mutants` | planted-fault table and the Yosys proofs of its equivalent rows |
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
| 64-byte reads, 128 outstanding, idle round trip at s_axi of 130 cycles | 85 % | 71.5 % (73.4 % with a 4-cycle far memory) | `make test TEST=rd_throughput SEED=1` |
| credit loop on an idle reverse link at x16 | 64 cycles | 27.9 mean, 28 worst, peak 11 rows held (ST) | `make test TEST=credit_loop SEED=1` |
| goodput at a flit error rate of 1e-3 | 90 % of error-free | 99.2 %, 1 replay each way | `make test TEST=retry_fer SEED=4 FER=1e-3` |
| goodput at a flit error rate of 1e-2 | none | 78.7 %, 7 and 12 replays | `make test TEST=retry_fer SEED=5 FER=1e-2` |
| cycles in STANDBY or deeper at 5 % load | 80 % | 86.6 % (A), 90.3 % (B) | `make test TEST=pm_residency SEED=2 LOAD=5` |
| the same at 1 % and 20 % load | none | 97.3 and 98.0 %, 56.4 and 72.5 % | `make test TEST=pm_residency SEED=2 LOAD=1`, `LOAD=20` |
| exposed STANDBY wake beyond the PHY wake time (single beat, single AR) | 16 cycles | 3 cycles at worst over 8 wakes | `make test TEST=pm_residency SEED=2 LOAD=5` |
| training to ACTIVE | 20,000 cycles | about 12,700 cycles | `make test TEST=bringup_x16 SEED=1` |
| top-level and unit tests | | 106 passed, 22 known-fail (listed below) | `make test` |
| Murphi models | | 5 runs pass, up to 4.3 million states (not rerun, the protocol did not change) | `make model` |
| formal proofs | | 20 passed, 0 failed | `make formal` |
| planted faults | | 25 killed, 4 proved equivalent by committed Yosys scripts, 1 waived | `make mutants` |
| worst setup slack at 480 MHz, WC, per unit | 0 ps | every unit positive: cd_upk 88.2, cd_pck 57.6, cd_crd 122.4, cd_lan 429.6 (the other units unchanged, see doc/synthesis.rst) | `make synth UNIT=<unit>` |
| cells per unit, for a layout of its own | about 60,000 | cd_upk 121,062, cd_axs 125,168, cd_stm 89,224 above it; cd_lan 58,941 and the others below | `make synth UNIT=<unit>` |
| worst setup slack of cd_top | 0 ps | -525 ps in the last run, before the unit timing fixes | `make synth` |

## Known issues

A known-fail test stays in `dv/tests/list.txt` and does not fail `make test`. The first group is data loss or hangs, so this is not a release.

- `random_mixed` seeds 1, 3 and 4 and `qchan_sleep_both`: the RAW class stops. Sender and receiver disagree by one slot on where a RAW row starts after some traffic, the receiver drops an arrival it takes to be beyond the grant, and raw flits are never delivered. AXI and stream traffic in the same runs is delivered and checked.
- `reset_link_a`, `reset_aux_a`, `reset_link_b`: after a reset of one domain the far stream sink sees beats of a packet the reference model no longer expects. The reset tests' check of a closing beat at the partner's `m_axis` and cd_stm's flush on link loss arrived together and have not been reconciled.
- `width_both`, `width_replay_lm`, `model_cases` (`width_lm_ack_lost`, `width_cross_ack_lost`), `width_cross`: the width-change rework of cd_lan and the lane monitor's rule for SYNC at a width switch were finished separately, and together the monitor sees a lane leave data mode inside a flit and zero CRC fields after a switch. Each side passed against the other's earlier version.
- `retry_fer` seed 4 at 1e-2: a replay goes out with fewer than six idle beats in front of it, once each way.
- `lane_repair_multi`: the second failure onto the second spare and the fall back to x8 after a third are not reached.
- `reg_errors`: CUT_PKT is never set, and a PROTO error keeps the link ACTIVE and cannot be cleared, because cd_upk raises it for every dropped beat and nothing takes the link down. `reg_counters_lane` fails with it.
- `wake_causes`: die B does not enter STANDBY while its `m_axis` is held, so the owed-credit and SYNC-alone cases are not reached. `qchan_off_both`: a request for OFF from die B on a quiet link is denied, so OFF entered from each die is not shown.
- `width_policy`: under 4 % and 1 % load the policy does not narrow A to B, because an idle time of `CD_PWR_CFG.IDLE` cycles restarts the window and bursty light load never fills one.
- `model_cases` `replay_cut_by_ack`: the testbench has not yet produced a replay that an ACK cuts short.
- `rd_throughput`: 71.5 % against 85 %. cd_upk hands the R header to cd_axs as a beat of its own, so four 64-byte reads take five beats on that port, which caps reads at 80 %.
- Unit size: cd_upk (121,062 cells), cd_axs (125,168) and cd_stm (89,224) are above the roughly 60,000 cells that one layout run can take on a 24 GB machine. doc/synthesis.rst gives where their cells go. The segment staging of cd_axs_wstage, cd_axm_rstage and cd_stm_tx still repeats the same logic, and the top-level and cd_axs unit testbenches still have their own AXI memory models.
- `cd_top` has not been synthesized since the timing fixes of cd_upk, cd_pck, cd_lan and the clock gate, so its -525 ps figure is old. Only cd_pwr was placed and routed, and the gate-level check from X was not run.
- NAKs that cross are lost: when both directions see an error within one round trip, each NAK reaches a receiver that is discarding after its own error, and both recover through the replay timer. cd_rtx can also start a control flit between a width LM and the switch, which no test has shown failing.
- The Q-Channel handshake has about 100 `aclk` cycles of margin at the reset value of `CD_PWR_TMR.QACCEPT`, so one retried sideband frame makes it time out and deny.
- A TRAIN written while the partner's LINK_DOWN frame is still in flight is overtaken by it and both dies stay DOWN. The tests wait for the partner to be DOWN first.
- The coverage target is not built, and `make model` (about ten minutes) is not run by `.ci/run`.
- The Murphi model of the link is run in three smaller configurations because the full one exceeds five minutes; `doc/retry_model.rst` says what each leaves out.
