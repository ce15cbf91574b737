# Cordierite-D2D

Cordierite-D2D is a die-to-die adapter for a 16-lane chiplet link with two repair lanes at 480 MHz (32 bits per lane per cycle). It carries AXI4, AXI4-Stream and raw 256-byte flits in CRC-protected, replayed 256-byte flits. The RTL is Verilog-2005 and the testbench is module-based SystemVerilog. The specification is `doc/interface.rst`. This is version 1.1, which `CD_ID` reports as 0xCD2D0110. It adds an optional Reed-Solomon FEC (`cd_fec`) for links with random bit errors.

```
 s_axi ---> cd_axs --+                                          +--> cd_axm ---> m_axi
 s_axis/s_flit ---> cd_stm --+--> cd_pck --> cd_rtx --> cd_fec --> cd_lan ==> 18 PHY lanes
                                  cd_crd (credits)                           ||
 m_axis/m_flit <--- cd_stm <--+-- cd_upk <-- cd_rtx <-- cd_fec <-- cd_lan <===+
 s_axi R/B <------- cd_axs <--+
 cd_trn training   cd_pwr power states   cd_sbd sideband   cd_reg APB registers
```

## Features

These work in the top-level tests named after them (two dies through lane models, with every unit's bound checker active):

- training over the sideband at x16, x8 and x4, with lane reversal, four words of skew and a dead lane (`bringup_x16`, `bringup_x8`, `bringup_x4`, `bringup_rev_skew_dead`), and every transmit lane outside the lane map in electrical idle while ACTIVE (`lane_idle_power`);
- AXI4 reads and writes end to end with AXI4-Stream packets and raw flits in the same run (`axi_basic`, `random_mixed` seeds 1 to 8, with and without the width policy, every side field compared), exclusive accesses passed through to the far memory or answered by cd_axm, across a retrain and a link loss (`axi_exclusive_pass`, `axi_exclusive_xmon`, and at random with several IDs and other writes to the same lines in flight, `axi_exclusive_random`), 1 KiB write bursts at line rate (`wr_throughput`), RREADY or BREADY held low without blocking the other response (`rready_block`, `bready_block`), narrow, FIXED, WRAP and 256-beat bursts, bursts that end a 4 KiB page, far SLVERR and DECERR and responses out of order across IDs, with every channel throttled at both ends (`axi_corners`, `axi_stress`), and exactly 64 writes and 128 reads outstanding with BREADY or RREADY held low (`axi_limits`);
- 4 KiB stream packets both ways (`pair_stream_x16`), stream segments that close on an idle timeout counted at the port, also behind a full descriptor queue and a replay (`stream_pause`, `stream_flush`), 256-byte raw flits both ways (`raw_throughput`), every TKEEP pattern, TID and TDEST at their limits and all 256 TIDs open at once (`stream_corners`), raw flits beside streams through width changes and a retrain (`stream_raw_link`), lent stream credits kept through a reclaim for another class while the stream runs (`reclaim_streaming`), every class starved on an empty pool and served after a reclaim (`reclaim_classes`), ACKs, credits and loans on time while a source stalls inside a message (`source_stall`), and the answer to a starved flag within its bound at x16, x8 and x4 in both directions with every class starved behind slow consumers (`starved_answer`);
- CRC-32 on both flit halves checked against zlib on every transmitted flit, go-back-N replay with NAK, replay timer and sequence wrap (`retry_fer` at 1e-3 and 1e-2, `seq_wrap_replay`, `retry_sparse`, `nak_standby`), framing after a zeroed type byte or a false flit start, and crossing NAKs (`frame_slip`, `frame_false_start`, `nak_cross`), a retrain after eight judged CRC errors in a row or eight timeouts without progress, with nothing lost (`retry_burst`, `retry_ack_loss`), ACK-only control flits (`ack_only`), recovery from a lost credit update (`credit_update_lost`);
- lane repair under traffic: a lane that dies is found by the retrain and replaced by a spare at x16 (`lane_repair` with lanes 6, 0 and 15), a second failure takes the second spare and a third falls back to x8 (`lane_repair_multi`);
- run-time width change by drain and resume, both directions on their own and together, a replay that crosses the width LM, a lane failing in the middle of a change, and the width policy narrowing to x8 and x4 under light load, and every pair of widths in each direction (`width_cross`, `width_both`, `width_replay_lm`, `width_fail`, `width_policy`, `width_pairs`);
- transmit STANDBY per direction with every wake cause of the specification, and SLEEP and OFF through the Q-Channel with the partner's agreement over the sideband, started from either die (`pm_residency`, `wake_causes`, `wake_same_cycle`, `qchan_traffic`, `qchan_traffic_off`, `qchan_sleep_both`, `qchan_off_both`, `qchan_replay`, `qchan_replay_accept`, `qchan_remote_wake`, `qchan_partner_busy`, `qchan_stalled_sink`, `qchan_sleep_awake`, `qchan_off_awake`), requests denied in time while the partner's auxiliary domain is held in reset (`qchan_partner_reset`), RETRAIN written on either die before, during and after the partner's acceptance, with both dies ending in the same state (`event_qchan_retrain`), no width change and no new data flit once a SLEEP request is on the sideband, and an idle link kept at x16 by the width policy (`event_sleep_width`), and a transmit lane that dies during the handshake, in SLEEP or during the wake repaired by the wake's retrain with AXI and stream work queued at both dies, sequence numbers kept and nothing lost (`event_sleep_lane`), ports kept closed through an OFF exit until the link is ACTIVE with work waiting at either die (`off_exit_ports`), ports reopened with SLVERR answers after DISABLE written in SLEEP (`sleep_disable`), QACTIVE raised by new work at a sleeping die's ports with its `lclk` stopped, in SLEEP and OFF at either die (`qactive_lclk_stop`), training, a partner's reset and a remote register read while the pair is held in OFF, then the wake (`off_partner_train`), and SLEEP and OFF requests, retrains, lane deaths and link resets at random under traffic, with nothing lost and every retrain counted (`power_storm` seeds 1 to 6);
- a reset of either clock domain of either die in mid-traffic, during training and during SLEEP, with SLVERR for the transactions the link lost and cut stream packets closed at the partner (`reset_link_a`, `reset_aux_a`, `reset_link_b`, `reset_aux_b`, `reset_train`, `reset_sleep`), and TRAIN written on the partner before and after the LINK_DOWN frame of such a reset arrives (`train_linkdown_race`), and no training frame of an earlier training taken once both dies are ACTIVE after the sideband lost every frame of one die for a while during training (`stale_train_loss`);
- the register map, the header in `sw/` checked against it over DPI-C, remote register access, ended with ERR when the partner's auxiliary reset follows its acknowledgement (`reg_remote_reset`), never completed by an answer owed from before the partner's reset (`reg_resp_stale`), the error status with a fatal protocol error taking the link down, and the counters, with CD_TX_FLITS exact across retrains that cut flits (`reg_access`, `reg_header`, `reg_remote`, `reg_errors`, `reg_counters`, `reg_counters_mixed`, `reg_counters_lane`, `tx_flits_retrain`).
- the FEC option (`CD_LINK_CFG.FEC_EN` on either die): eight interleaved Reed-Solomon codewords per flit with the parity in slot 14, one symbol per codeword corrected, checked against the galois package in its unit test, proved for every single-symbol error, and at the top level with random bit errors on every lane from reset (`fec_ber` at 1e-5 and 1e-4), a corrected type byte with no replay (`fec_type_err`), a bit error in the type byte of an idle lane-0 word before and after the switch SYNC of every width change with no retrain, replay or NAK (`fec_width_flip`), a bit error in the count field of a MARKER word at a SLEEP wake with no retrain (`fec_marker_flip`), both FEC counters exact against the lane monitor (`reg_counters_fec`), and the throughput, latency, credit, power, lane repair, width change, retry and SLEEP tests of the first release with FEC on (the `+FEC` rows of the list).

Every unit also has a self-checking unit test, the retry protocol is model-checked in Murphi, and FIFOs, credits, the parser limit, replay-entry freeing, the sideband's alternating bit, the Q-Channel handshake, the write queue bound of the cd_upk parser and the kept TRAIN of cd_trn have SymbiYosys proofs.

## Running

```
make lint        # Verilator -Wall and slang on every unit and on cd_top
make test        # every test in dv/tests/list.txt, closing with "N passed, N failed"
make elab        # Yosys: no latches, loops, undriven or multiply driven nets
make test TEST=pair_stream_x16 SEED=11
make test TEST=retry_fer SEED=4 FER=1e-3
make test TEST=pm_residency SEED=2 LOAD=5
make test TEST=lane_repair SEED=9 FAIL_LANE=6
make test TEST=fec_ber SEED=3 BER=1e-5   # FEC on both dies, random bit errors on every lane
make model       # Murphi models of the retry protocol (apt package rumur)
make formal      # SymbiYosys proofs
make mutants     # the 112 planted faults (deliberate test bugs) of dv/mutants/table.tsv, each on a copy
make coverage    # the test list again with coverage builds, then line, branch and cover-point figures (TEST/SEED run a part, reported but not judged)
make synth UNIT=cd_pck    # ASAP7 synthesis and timing of one unit (cd_top without UNIT)
make synth UNIT=cd_upk SUB=cd_upk_prs   # one sub-block of a unit (syn/blocks.txt)
make pnr UNIT=cd_rtx SUB=cd_rtx_tx       # layout of one sub-block
make pnr UNIT=cd_pwr      # layout of one unit
make routed UNIT=cd_rtx   # timing of a unit from its routed blocks, with their parasitics
make gate UNIT=cd_pwr     # the synthesized netlist from X in Icarus, control outputs known after reset
make gate_top UNIT=cd_pwr # bringup_x16 and axi_basic with the unit's netlist inside the RTL top
```

`.ci/run` installs what is missing (galois from PyPI among it) and runs `make lint`, `make mutants`, `make formal`, `make test` and `make elab`; all outputs go to `build/`. `make coverage` is not part of it and is run on its own, because it builds and runs the whole list a second time, which would take `.ci/run` past 100 minutes on two cores.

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

Unless a row says otherwise, the figures come from one `.ci/run` on a clean clone of the 1.1 tree (before its last document changes), on eight cores, and the rows added since name their own runs. It took 47.4 minutes: `make test` 304 passed and 1 known-fail (305 rows; the FEC rows were still marked known-fail in that clone and all 14 passed), `make mutants` 84 killed, 6 proved equivalent, 2 waived and no survivor (92 rows), `make formal` 39 passed, `make coverage` no problem (95.6 % at worst, cd_stm lines, every cover point reached), `make lint` and `make elab` pass. Every throughput, latency and power figure below is read from the logs of that run, and the figures with FEC off are those of release 1.0.1.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| x16 stream payload, 4 KiB packets both ways | 90 % | 91.1 % A to B, 91.1 % B to A | `make test TEST=pair_stream_x16 SEED=11` |
| x16 raw flit payload, 256-byte flits both ways | 85 % | 88.2 % A to B, 88.2 % B to A (the slot limit of a 17-slot message) | `make test TEST=raw_throughput SEED=1` |
| 1 KiB AXI4 write bursts | 88 % | 90.1 %, also 90.1 % with the width policy on | the `wr_throughput` rows of `make test` (seed 1, and seed 2 with `+WPOL`) |
| AR accepted to AR issued beyond the PHY delay, idle gaps of 40 to 4,000 cycles | 24 cycles | 21 at every gap, also with the width policy on | the `ar_latency` rows of `make test` (seed 1, and seed 2 with `+WPOL`) |
| 64-byte reads, 128 outstanding, idle round trip at s_axi of 130 cycles | 85 % | 85.4 % (88.1 % with a 4-cycle far memory); B to A 3.79 reads per R message, 14.95 slots per data flit, 15 control flits among 599 (14 credit updates, one starved answer), 121.7 reads outstanding at `s_axi` on average, loaded round trip 143.4 cycles mean and 154 worst | `make test TEST=rd_throughput SEED=1` |
| the same with the width policy on, and at x8 | none | 85.4 % (88.1 %), and at x8 42.9 % of 64 bytes per cycle (43.9 %) | rows `rd_throughput` 2 `+WPOL` and 1 `+WIDTH=8` of `make test` |
| credit loop on an idle reverse link at x16 | 64 cycles | 27.9 mean, 28 worst, peak 11 rows held (ST) | `make test TEST=credit_loop SEED=1` |
| lent ST rows released while ST streams and the partner reclaims for WR | 0 | 0 in seeds 1, 2 and 7, largest ST gap 52, 43 and 52 cycles against a bound of 164 | the `reclaim_streaming` rows of `make test` |
| ACK, credit and starved-flag answer delays while a source stalls inside a message | none | ACK 44 cycles, ST credit 37, starved answer 36 against the specification's 64, loan 13 cycles after the first starved flag, no timeout or replay (seeds 1 and 2) | the `source_stall` rows of `make test` |
| starved-flag answer with every class starved, both directions | 64, 80 and 96 cycles at x16, x8 and x4 | 44, 43 and 25 cycles at worst at die A and 44, 31 and 37 at die B, over 846/849, 587/592 and 418/426 answers, and every answering header's credits cover the rows freed by the flag's arrival (least margin 4 rows, the pool's loan) | the `starved_answer` rows of `make test` (seed 1, `+WIDTH=8`, `+WIDTH=4`) |
| goodput at a flit error rate of 1e-3 | 90 % of error-free | 97.7 %, 11 replays from A and 7 from B | `make test TEST=retry_fer SEED=4 FER=1e-3` |
| goodput at a flit error rate of 1e-2 | none | 80.1 to 82.3 % over seeds 1 to 6, no retrain | the `retry_fer` rows with `+FER=1e-2` |
| cycles in STANDBY or deeper at 5 % load | 80 % | 86.8 % (A), 90.6 % (B) | the `pm_residency` row of `make test` with `+LOAD=5` |
| the same at 1 % and 20 % load | none | 96.8 and 97.4 %, 55.1 and 69.9 % | the `pm_residency` rows of `make test` with `+LOAD=1` and `+LOAD=20` |
| exposed STANDBY wake beyond the PHY wake time (single beat, single AR) | 16 cycles | 2 cycles at worst over 8 wakes | the `pm_residency` row of `make test` with `+LOAD=5` |
| width policy | x8 and x4 under light load | x8 at 21.8 % load, x4 at 5.0 %, held at 32.1 % and 12.8 %, back to x16 204 cycles into a backlog | `make test TEST=width_policy SEED=1` |
| x16 stream payload with FEC on, 4 KiB packets both ways | 84 % (ceiling 86.2 % with 14 slots) | 85.0 % A to B, 85.0 % B to A | the `pair_stream_x16` row with `+FEC` of `make test` (seed 11) |
| FEC goodput at a bit error rate of 1e-5 on every lane from reset, against the test's own error-free phase | 95 %, no retrain | 99.1 % (83.4 and 82.6 % of line rate against 83.6 and 84.0 %), trained at x16, 91 and 98 symbols corrected, no window uncorrected, no framing loss, no replay, no retrain | `make test TEST=fec_ber SEED=3 BER=1e-5` |
| the same at 1e-4 | none | 91.4 %, trained at x16, 919 and 943 symbols corrected, 8 and 12 windows uncorrected, 9 and 13 replays, no retrain | the `fec_ber` row with `+BER=1e-4` of `make test` |
| the same at 1e-5 and 1e-4 with other seeds | 95 % at 1e-5, no retrain | 99.8 % (seed 1) and 98.9 % (seed 2) at 1e-5 with no replay, 90.4 % at 1e-4 (seed 1) with 12 and 11 replays, no retrain in any | the `fec_ber` rows of `make test` with seeds 1 and 2 |
| width changes with FEC on and bit errors at 1e-5 | | 13 and 17 width changes, no replay, both FEC counters equal to the lane monitor | the `width_cross` row with `+FEC +BER=1e-5` of `make test` |
| AR latency with FEC on | 24 cycles | 23 at every gap | the `ar_latency` row with `+FEC` of `make test` |
| credit loop with FEC on | 64 cycles | 29.8 mean, 30 worst | the `credit_loop` row with `+FEC` of `make test` |
| cycles in STANDBY or deeper at 5 % load, FEC on, bit error rate 1e-5 | 80 %, and 16 cycles of exposed wake | 86.2 % (A), 90.2 % (B); exposed wake 2 cycles at worst over 8 wakes | the `pm_residency` row with `+FEC +BER=1e-5` of `make test` |
| one bit error in the type byte of a lone flit, FEC on | corrected, no replay | corrected in all four rounds: CD_FEC_CORR up by one, CD_REPLAYS, CD_NAKS and CD_CRC_ERRS unchanged | `make test TEST=fec_type_err SEED=1` |
| CD_FEC_CORR and CD_FEC_UNCORR against the lane monitor | equal | 216 and 216 symbols, 4 and 2 windows, equal on both dies | `make test TEST=reg_counters_fec SEED=1` |
| training to ACTIVE | 20,000 cycles | 12,699 cycles | `make test TEST=bringup_x16 SEED=1` |
| top-level and unit tests | | 466 rows in the eight-core `.ci/run` of the final RTL, none failed and none known-fail. New rows: `off_partner_train`, `axi_exclusive_random`, `starved_answer` seeds 2 to 4 at each width and `+POOL_CAP=0`, `tx_flits_retrain` with `+CUT`, `event_qchan_retrain` seeds 11, 12 and 16, `cd_pwr.sleep_skew` and `cd_pwr.wpol_idle_edge` | `make test` |
| line and branch coverage per unit | 90 % | 95.6 % (cd_stm lines) at worst, cd_fec 100 %, all cover points of the test plan reached, from the 1.1 run; not run on the whole list since `make coverage` became a target of its own, and cd_fec reaches 238 of 238 lines and 86 of 86 branches from its unit rows alone | `make coverage` |
| Murphi models | | on the 1.1 tree 4 of 7 runs pass at a load average of up to 26 and 3 pass the 300-second limit (see known issues); on the 1.0.1 tree all 7 passed on a quiet machine, up to 5.6 million states (`retry_width`, 186 s) | `make model` |
| formal proofs | | 45 passed, 0 failed, 0 known-fail, with the cd_trn proof of the kept TRAIN and the ACK notice by k-induction, its wake task (a loss in SLEEP or during a wake with a kept TRAIN), and the cd_sbd property that no training frame is taken while OFF holds the link domain (`make formal` in the eight-core `.ci/run` of the final RTL) | `make formal` |
| planted faults (deliberate test bugs) | | 146 killed, 6 proved equivalent by committed Yosys scripts, 2 waived, no survivor (154 rows), in the eight-core `.ci/run` of the final RTL | `make mutants` |
| `.ci/run` on two cores (`taskset -c 6,7`) | 100 minutes | 69.5 minutes on a clean clone of an earlier tree with 434 rows and 154 planted faults, with an empty HOME, pinned to two cores beside a layout on four others until its last 45 minutes (lint 0.2, mutants 35.1, formal 2.7, test 31.1 with a top-level build of 1,078 s, elab 0.2), none failed, exit status 0. The present tree, with 466 rows and 167 planted faults, was not run on two cores | `.ci/run` |
| `.ci/run` on eight cores | | 26.1 minutes on a clean clone of the final RTL, with an empty HOME, alone on the machine (lint 0.1, mutants 11.0 with 158 killed, 7 proved and 2 waived of 167, formal 1.2 with 45 passed, test 13.4 with a top-level build of 580 s, elab 0.1), exit status 0. The later commits change only documents | `.ci/run` |
| worst setup slack of cd_top at 480 MHz, WC | 0 ps | 82.0 ps on `lclk`, 3,403.6 ps on `aclk`, no failing endpoint, 413,794 cells (cd_upk 117,519, cd_lan 62,112, cd_axs 46,426, cd_stm 44,732, cd_rtx 42,561, cd_pck 39,792, cd_axm 23,204, cd_reg 13,879, cd_trn 7,875, cd_crd 5,335, cd_sbd 5,305, cd_pwr 4,106, 948 at the top level), on the 1.0 RTL and not run again on 1.0.1 | `make synth` |
| worst setup slack per unit | 0 ps | every unit and every sub-block positive; on the latest RTL cd_pwr 654.5, cd_sbd 685.5, cd_trn 774.1 and cd_fec 417.6 ps (synthesized by `make gate`), cd_axs 204.0 and cd_stm 339.9 ps (`make synth`), and on the 1.1 RTL with the changes since, cd_upk 43.6 ps (its sub-blocks 25.1 to 474.4 ps under port budgets that add up to the period), cd_reg 200.2, cd_rtx 334.0, cd_pck 360.4 and cd_lan 454.8 ps (doc/synthesis.rst) | `make synth UNIT=<unit>`, `make synth UNIT=cd_upk SUB=<block>`, `make gate UNIT=<unit>` |
| cells per block, for a layout of its own | about 60,000 | cd_upk 115,690 above it, laid out by sub-blocks of 1,960 to 37,156; cd_lan 60,915, cd_axs 45,314, cd_rtx 43,145 and cd_stm 42,943, each past the 40,000 at which the requirements allow a layout by sub-blocks, split into blocks of 2,333 to 27,010 (cd_rtx_tx 17,772, cd_rtx_rx 25,529, cd_axs_rd 17,901, cd_axs_wr 26,745, cd_stm_tx 16,205, cd_stm_rx 25,034, cd_stm_raw 2,333, cd_lan_tx 20,079, cd_lan_rx_map 27,010, cd_lan_rx 17,348), every block with positive slack and a floorplan; cd_pck 37,087, cd_fec 35,338, cd_axm 23,068 and the small units laid out whole (doc/synthesis.rst) | `make synth UNIT=<unit> SUB=<block>`, `make pnr UNIT=<unit> SUB=<block> STOP=floorplan` |
| layout, routed with no DRC and positive setup and hold at WC and BC | | signed off with the corrected check (worst data setup and hold per corner, recovery and removal apart): on their latest RTL cd_pwr (the first two-clock unit under the crossing bound), cd_sbd, cd_trn, cd_reg, cd_fec (the first unit of over 30,000 cells whole under the corrected check, 87 min, 12.9 GB), `cd_rtx_tx` and `cd_rtx_rx`, WC setup 409.5, 593.2, 515.8, 15.7, 207.0, 171.7 and 276.2 ps, BC hold 29.3, 27.6, 35.8, 16.6, 17.9, 14.4 and 31.3 ps; on the RTL of this release cd_stm_rx, cd_axs_rd, `cd_stm_tx` (with its tiles in columns, 52 min, 11.3 GB) and `cd_stm_raw` (tiles in columns and hold repaired to 20 ps, 39 min, 7.6 GB), WC setup 552.5, 282.1, 74.5 and 533.0 ps, BC hold 47.5, 11.9, 5.1 and 18.0 ps; and cd_crd, cd_upk_bq, cd_upk_rdr_single, cd_upk_rdr and cd_upk_rdr_hdr on RTL this release leaves unchanged, WC setup 84.1, 228.1, 1.4, 7.5 and 4.3 ps, BC hold 18.8 ps or more; and the three blocks of cd_lan on RTL this release leaves unchanged, `cd_lan_tx`, `cd_lan_rx` and `cd_lan_rx_map`, WC setup 321.9, 276.8 and 487.5 ps, BC hold 38.4, 14.9 and 29.8 ps. Each took 11 to 93 min and up to 12.9 GB on four threads. cd_rtx timed from its two routed blocks of the latest RTL with their parasitics: 784.4 ps setup and 127.0 ps hold at WC, 54.0 ps hold at BC (`make routed UNIT=cd_rtx PNR=<layout build>/pnr`). The other blocks fail or have no layout under the corrected check (see known issues) | `make pnr UNIT=<unit>`, `make pnr UNIT=<unit> SUB=<block>`, `make routed UNIT=<unit>` |
| netlist from X, control outputs known after reset | | pass on the RTL of this release for every unit and `cd_top` (63 outputs). cd_stm, cd_axs, cd_axm, cd_lan, cd_upk, cd_pck, cd_crd and cd_fec were synthesized again from this RTL and checked in one pass, 9 to 43 outputs a unit, each `make gate` run of one to three units taking under 8 minutes and 1.3 GB (doc/synthesis.rst) | `make gate UNIT=<unit>`, `make gate UNIT=cd_top` |
| top-level test on a netlist | one test | on the latest RTL, `bringup_x16`, `axi_basic`, `axi_basic` seed 3 `+FEC` and `fec_ber` seed 1 at 1e-4 (so the correction path of cd_fec is used) pass with the netlists of cd_pwr, cd_trn, cd_sbd, cd_reg and cd_fec together in both dies (build 1,205 s, 6.36 GB), and `bringup_x16`, `axi_basic`, `axi_basic` seed 3 `+FEC` and `rd_throughput` seed 1 with the netlist of cd_pck (1,010 s, 6.33 GB). `bringup_x16`, `axi_basic` and `axi_basic +FEC` pass with the netlists of cd_rtx and cd_crd on their latest RTL (build 5,041 s, 5.64 GB), of cd_rtx and cd_axm together (2,354 s, 5.85 GB), and `bringup_x16`, `axi_basic`, `axi_basic` seed 3 `+FEC` and `pair_stream_x16` seed 11 with those of cd_stm and cd_axs together (1,508 s, 4.78 GB), on the RTL of this release. The netlist of cd_lan passed on the 1.1 RTL, which this release leaves unchanged, and that of cd_upk before the last parser change | `make gate_top UNIT=<units joined by +> MAX_MEMORY=7`, `make gate_top UNIT=cd_stm+cd_axs TEST="bringup_x16 axi_basic axi_basic:3:+FEC pair_stream_x16:11" MAX_MEMORY=9`, `make gate_top UNIT=cd_pwr+cd_trn+cd_sbd+cd_reg+cd_fec TEST="bringup_x16 axi_basic axi_basic:3:+FEC fec_ber:1:+BER=1e-4" MAX_MEMORY=7` |


## Known issues

A known-fail test stays in `dv/tests/list.txt` and does not fail `make test`.

- Unit size: cd_upk has 115,690 cells (`make synth UNIT=cd_upk`, 43.6 ps of slack), above the roughly 60,000 that one layout run can take on a 24 GB machine, so it is synthesized and laid out by sub-blocks (`make synth UNIT=cd_upk SUB=<block>`, each netlist under its own module name): the parser 37,156 cells, the buffer 22,570, the three readers 10,729, 7,594 and 11,965, and the B queue 1,960. The parser's fill count reaches the buffer from a copy of its register, which a Yosys equivalence check run by hand proved equal to the 1.1 parser at all 23,780 output points (not committed as a target) and the checker asserts every cycle. `syn/cd_upk_budget.sdc` splits every path between two blocks into an output and an input budget that add up to the period, and every block meets 480 MHz under them, with 25.1 to 35.2 ps of slack for the readers, 27.3 ps for the parser, 32.3 ps for the buffer and 474.4 ps for the B queue. These margins hold for the synthesized blocks with ideal clocks. Timed as a whole from the same block netlists without the splits (`make routed UNIT=cd_upk SPEF=0`), the unit has 152.3 ps of WC setup slack and 15.1 ps of BC hold slack across its block boundaries, with no clock trees. The readers were laid out before the budget file existed (see Layout).
- Layout: the layout check read recovery and removal slack as setup and hold until this release, and only the blocks of the layout row above are signed off with the corrected one, so `make pnr` as a whole has not passed. cd_pck and cd_axm have no layout under the corrected check (their earlier layouts took 3 h 15 min and 2 h 21 min, with 14.6 and 16.4 GB). `cd_axs_wr` (27,590 cells) missed after two attempts. The first failed detailed placement after clock tree synthesis, because the dummy load of one RAM tile's clock leaf found no free site among the tile halos, and the second, built without dummy loads, routed with no DRC violation and 65.0 ps of WC setup slack but fails BC hold by 17.6 ps at the write data of one side RAM tile, whose clock leaf buffer was legalized far from it (five worst endpoints -14.3 to -17.6 ps, all on that tile, 78 min, 14.9 GB). A tile arrangement that leaves rows beside each tile's clock pin was not tried. The cd_upk parser missed after two attempts. The first (37,734 cells) routed with no DRC violation and failed WC setup by 45.9 ps at its outputs to the buffer (2,136 endpoints). Its output budgets then came from that layout, and the parser now registers the usable slot count of a beat, which took the FEC mode input off its slot walk. The second (37,156 cells, 42 percent, 2 h 9 min, 14.9 GB) routed all 37,715 nets with no DRC violation and meets hold with 20.8 ps at WC and 29.9 ps at BC and BC setup with 109.0 ps, but fails WC setup by 16.4 ps at `prs_wq_data[223]`, on the write queue's read pointer to the data outputs that the buffer takes at its split of 570 ps (five worst endpoints -9.4 to -16.4 ps). A later split for those outputs would take about 20 ps from the buffer's input of the same data, and the buffer was not timed under such a split, so it was not tried. `cd_upk_buf` (22,570 cells) missed after two attempts. The first ended global routing with congestion at 40 percent. The second, with its tiles in a row along each of the south and north edges at 30 percent, had -83.5 ps of WC setup slack at 2,560 `buf_in_data` outputs after the repair that follows global routing, and the kernel killed its detailed routing for memory at 13.6 GB in the first optimization pass, with 11,143 violations. `cd_stm_tx` and `cd_stm_raw` missed in two attempts before the tile columns: at 25 percent their slot RAM tiles with 6 um halos did not fit in macro placement, and at 18 and 15 percent detailed routing was killed for memory (20.1 GB and 14.8 GB). `syn/tile_columns.tcl` now stands their tiles in columns facing the logic at 35 percent, which brought the die of `cd_stm_raw` from 192.5 to 126.7 um and its global-route wire length from 561,894 to 247,609 um. With them and a hold repair to 20 ps (the flow repairs hold on estimated wires only, and the routed wires speed the register clocks more than a tile's clock) `cd_stm_raw` passes (WC setup 533.0 ps, BC hold 18.0 ps, 39 min, 7.6 GB). `cd_axs_wr` missed BC hold only at RAM tile inputs in the same way. Its third layout, with the same hold setting, took 5,192 hold buffers at clock tree synthesis and ended global routing with a total overflow of 73 at 25 percent use of the routing resources (`GRT-0116`, after 33 min). `syn/config.mk` now lets its global routing end with that overflow for detailed routing to clear, and that layout has not been run. `cd_stm_tx` passes with the tile columns (WC setup 74.5 ps, BC hold 5.1 ps, 52 min, 11.3 GB). The readers of cd_upk close with 1.4, 7.5 and 4.3 ps at WC, and cd_reg with 15.7 ps. cd_pwr, cd_reg and cd_sbd are laid out under the bound on the lclk-aclk crossings. cd_rtx is the only unit timed from its routed blocks. cd_axs, cd_stm, cd_lan and cd_upk pass the same step from their synthesized blocks without parasitics (`make routed UNIT=<unit> SPEF=0`).
- A starved flag is answered in the next data flit, and a control flit goes only when no data flit starts within a 32-cycle hold. The specification bounds the answer at 64 cycles at x16, 80 at x8 and 96 at x4. `starved_answer` checks it at x16, x8 and x4 in both directions (45, 31 and 37 cycles at worst), and counts any flit from the partner as the answer, because every header carries the ACK and credits. In the last flit that starts within the bound, each flagged class's counter must cover the dedicated rows and every row freed at the answering die's consumer ports by the time the flagged flit arrived. Loans from the pool are not judged, because the specification does not bound their size, so with the pool's 4 rows per class an answer up to 4 rows out of date would pass. The `+POOL_CAP=0` row has no loans and no slack. Freed rows are counted at the port handshakes, so the count is a lower bound. No row empties the pool, so no credit release has been judged. Each width runs seeds 1 to 4.
- A receiver that missed a width LM discards every flit until the replay goes back to the old width, and a receiver whose ACK of the LM was lost takes one CRC error and a NAK when the LM is replayed at the old width.
- With `CD_PWR_CFG.IDLE` at its reset value (16), bursty light load never narrows the link, because an idle time returns it to x16 and restarts the window (Width policy). `width_policy` raises IDLE.
- `cd_ram_1r1w` gives read data for the cycle after the read only, as the ASAP7 register files do. `+RAM_SCRAMBLE` makes the RAM models load noise in every cycle without a read, and the list has unit and top-level rows with it. Only those rows run with it.
- cd_trn has its own unit bench (two dies, modelled lanes and sideband) since 1.1, but the TRAIN and LINK_DOWN race is tested at the top level only (`train_linkdown_race`).
- `axi_exclusive_random` judges exclusive outcomes with other writes to the same lines in flight. Its model takes a far access as issued anywhere from its valid to its handshake at `m_axi`, and a failed exclusive write as decided anywhere between its AW and its B at `s_axi`, so a monitor that clears reservations when a write arrives rather than when it is issued is not always caught. A read with a write to its lines in flight is checked only for its ID and length, and the rows do not count whether a reservation was evicted.
- Coverage counts Verilator's statement blocks and branch arms rather than every source line, and `cd_top.v` is excluded whole.
- The width policy tells a flit with a width LM from the `pck_rtx_wlm` and `upk_trn_wlm_valid` signals and, since 1.1, a replay of the width LM flit from `rtx_pwr_lm_replay` (`cd_pwr.wpol_replay`). A credit-release LM flit still counts as load and a width LM flit that also carries data counts as none. An exact count needs an LM-only flag from cd_pck and cd_upk.
- The initiator of a SLEEP or OFF request sends PWR_REQ only once its receive direction is back at the trained width, so a partner whose idle time is longer than `CD_PWR_TMR.QACCEPT` makes the request end in a deny. The partner commits exactly as its PWR_ACCEPT starts on the wire only when nothing else waits in its sideband queue.
- `event_qchan_retrain` places RETRAIN on the committed initiator up to 2,000 cycles after PWR_ACCEPT, every one of them before its QACCEPTn, so a RETRAIN written after QACCEPTn is not placed by it. A write within 160 ns of a commitment, and one on the partner just before PWR_REQ, may end either way, and the test then takes either outcome on which both dies agree. The 160 ns is the test's own margin, because the specification gives no time for taking a frame or a register write. `wake_causes` writes `CD_PWR_CFG.IDLE` = 1, below the least value that Width policy names.
- A wake that finds a dead lane retrains with the lane test, which takes about 9,000 cycles (two sideband exchanges), and a spare or unused lane that dies also forces that retrain. A retrain that keeps timing out now repeats as a retrain, and a partner in DOWN ignores it, so only its LINK_DOWN ends that loop.
- The outstanding counts of cd_axs are not reset on link loss. They rely on every drained read ending with RLAST and every drained write with one B. The checker now asserts that no transaction is open at `s_axi` when error mode ends (`a_err_end_clean`), and `cd_axs.loss_limits` takes the full 128 reads and 64 writes again after a loss with both tables full. That case passes on the 1.0.1 RTL too, so it guards against a leak rather than showing one.
- FEC option: the proof of single-symbol correction takes the linearity of the syndromes from per-step proofs joined by a written argument, because whole-chain proofs did not finish in ten minutes, and the 16-entry hold buffer bound of cd_fec is asserted in simulation only. Four of ten random one-line changes to an earlier version of `cd_fec_rx` survived its bench and were not looked at again. Ten new ones to `cd_fec_rx` and `cd_fec_tx` were all killed by the bench, which now also resets the link domain and drops `trn_link_up` in mid-traffic (`cd_fec.reset`), and five of them, with a fault that keeps the correction-path flag through a reset (m110, killed only by `cd_fec.reset`), are rows of the planted-fault table. Two more hand-planted reset faults (the hold buffer read pointer and the idle flag kept through reset) passed the rows they were run against and were not analysed further.
- FEC option: after a width change the receiver takes the gearbox phase only from SYNC (doc/interface.rst, Beats and lanes and Width change). The earlier hunt for a non-zero type byte kept a wrong phase only when the LM was taken after the SYNC of a widening to x8, and the cd_lan unit case `width_flip`, which forces that order, fails on the RTL of release 1.1 and passes now. At the top level `fec_width_flip` flips a bit in the type byte of an idle lane-0 word in the changes to each width in turn before the switch SYNC and after it, after it at x8 and x4 at a beat phase other than 0, where the receiver must not open a window. `width_switch_idle` checks at the transmit lanes that every switch has at least 16 idle beats at the old width between the width LM flit and its SYNC and six at the new width after it, with FEC off and on. The lanes of `width_pairs` and of the earlier `fec_width_flip` show 17 idle beats with FEC off and 16 with FEC on between the LM flit and the SYNC, and 7 and 8 after the SYNC ahead of a waiting flit at x8 and x16, so the six idle beats that the specification asks for are there. `fec_width_flip` seed 1 and `width_switch_idle` seed 1 with FEC off and on pass, and no switch to x4 with a flit waiting has been seen on the lanes. In the medium phases of `width_switch_idle` the 1 KiB packet that the test queues at each width LM flit often meets a waiting packet, so more than BACKLOG slots wait at the die and the direction returns to x16 at once, narrowing again a window later. The test therefore accepts a phase that ends wider than its target only within a window and 128 cycles of such a backlog, and counts the queued slots from the ports, an upper bound of the backlog that cd_pck counts. The late LM order is not reached at the top level. A bit error in the count field of the MARKER words that deskew takes makes deskew start over (25 to 37 cycles against 21 clean in `make test TEST=cd_lan.marker_count`), which is accepted, and a deskew delay beyond four words, which such an error could load before, is never loaded. At x16 the idle run after a width LM leaves about 3 cycles over the worst receive path with FEC on, which was worked out and not measured.
- FEC option, test limits: `fec_ber` runs at 1e-5 with seeds 1, 2 and 3 and at 1e-4 with seeds 1 and 3. The monitor's model of the far receiver treats a window with unknown lane words (at a width change) as uncorrectable and tracks the discard from the raw beats. The cd_rtx unit loop has no FEC mode, so FEC-on cd_rtx behaviour is checked by the directed `cd_rtx.rx_fec` and the top-level rows. The cd_lan `noisy` case stops its noise at each lane's first SYNC, because that bench has no decoder. If FEC_EN is written while a link-layer training is under way the two dies could settle on different modes; the specification allows configuration changes only while the link is DOWN. Leaving OFF resets the link domain, so FEC_EN is sampled again at the next training. cd_fec takes `trn_link_up` beside the mode, to empty its transmit register while the link is down.
- Two planted faults are waived with a written argument rather than a proof (m25 and m45, both in cd_rtx_rx).
- The netlist top-level test (`make gate_top`) passes for every unit, in groups each built with its netlists in both dies. cd_pwr, cd_trn, cd_sbd, cd_reg and cd_fec were run together on their latest RTL, also with `fec_ber` at 1e-4, which uses the correction path of the cd_fec netlist, and cd_pck alone on its latest RTL, also with `rd_throughput`. cd_rtx and cd_crd passed together on their latest RTL (build 5,041 s, 5.64 GB, `make gate_top UNIT=cd_rtx+cd_crd MAX_MEMORY=7`). cd_axm, cd_stm and cd_axs were run on the RTL of this release and cd_lan on the 1.1 RTL, which this release leaves unchanged. cd_upk was run on its RTL before the parser took the usable slot count of a beat into a register. Its run on the latest RTL stopped at the 7 GB build limit (7.12 GB) and was not repeated with a higher limit. Each group runs `bringup_x16`, `axi_basic` and `axi_basic +FEC`, and the cd_stm and cd_axs group also `pair_stream_x16`. Every test runs seed 1, except the seed 3 `+FEC` run and the seed 11 stream run of that group. The `+FEC` runs have no lane errors. The script checks build memory once a second, so a shorter spike can pass `MAX_MEMORY`, and it takes a netlist newer than every RTL file whatever RTL it came from. A group's build takes 17 to 42 minutes and up to 6.94 GB. The whole `cd_top` netlist in both dies has never built, and `make gate UNIT=cd_top` checks only that the outputs leave reset known.
- `make model` is not run by `.ci/run`. On the 1.1 tree it passed 4 of its 7 runs at a load average of up to 26, and `retry_width`, `retry_width_one_nak` and `rtx_pipe` passed the 300-second limit, which counts as a fail. Run again alone from the same build, `rtx_pipe` and `retry_width` passed in 248 s and 293 s and `retry_width_one_nak` found its expected violation in 146 s (doc/retry_model.rst). The Murphi model of the link is run in smaller configurations because the full one exceeds five minutes, and doc/retry_model.rst says what each leaves out. On a loaded machine the larger runs can pass their 300-second limit, which counts as a fail (`MODEL_TIMEOUT` raises it). The models do not describe the CRC. On the 1.0.1 tree `retry_width_one_nak` and `rtx_pipe` passed their limit at a load average of 29 and passed alone in 179 s and 257 s, close to it. The hold of a control flit behind a message is modelled without cycles, so the case of a hold and a starved sender ran past 10 million states without finishing and is not in the run.
- When a retrain cuts a damaged flit, the lane model still applies the flips meant for its missing beats to the zero words that follow, and one left two bits off zero keeps the far receiver in data mode for a beat of descrambled zeros. The monitor follows the receiver's rule there and counts such a beat as unknown. Of `fec_exit_count` seeds 1 to 7 only seed 2 has such a beat (B to A, one), and with the rule A's CD_CRC_ERRS and CD_FEC_UNCORR match the model (645 and 580). The model takes the unknown type byte of such a beat as a window start, which a real receiver misses with a probability of about 1/256 with FEC off.
- A window that cd_fec drains after the receiver left data mode, while the link is still ACTIVE, can draw a NAK while the partner retrains, as windows before the zero words do with FEC off. The cd_fec bench no longer insists that the windows after a data-mode gap of under 32 beats take the fast path when the segment before had errors.
- A written TRAIN is kept until the partner's ACK of our TRAIN_REQ, which cd_sbd passes to cd_trn as a notice in the order of the wire. A die whose link domain is held for OFF leaves training frames unacknowledged, so a partner that trains against it, for example after its own auxiliary reset and a TRAIN write, holds its power and register frames behind the retried TRAIN_REQ until that link domain runs, with a short gap at each end of its training step. `off_partner_train` holds a pair in OFF for 5,000 to 60,000 cycles while the partner is reset and then writes TRAIN, writes TRAIN only, or reads a register of the die in OFF, and then wakes it. When the partner's training timeout falls just after the wake, the partner takes the waking die's request of the older epoch as the answer to its new attempt, the waking die restarts on the newer request, and the partner's lane test ends with no good lane. Its LANE_RESULT carries no epoch, and the other die drops it because its own lane test has not begun, so both wait for the next timeout. The wake then takes 44,877 to 48,950 cycles instead of about 8,300 to 13,200 (seed 9, and seeds 47, 53, 56, 92, 95, 99 and 100 with `+OFF_CASE=a`). The training rules allow this, and the test allows it. An epoch in LANE_RESULT, or a die in REQ that ignores a request older than its own attempt, would remove it. The epoch check of the notice relies on cd_sbd voiding the outstanding TRAIN_REQ at a loss, because a loss restart keeps the epoch. Holding the ACK of a dropped training frame until the partner has taken our LINK_DOWN adds about one frame exchange after a link reset, and a lost ACK of that LINK_DOWN adds a retry of 1,536 cycles. The serial-order check of `cd_sbd.stale_trn` allows gaps for a while after each step end, which makes its order check looser. The proof of cd_trn's kept TRAIN leaves the notice free, so that a notice belongs to the current attempt rests on cd_sbd alone. `train_ack_race` creates the race only with a REG_RESP keeping B's sideband busy, never brings A's TRAIN_REQ closer than about 1,100 ns to B's reset, and never writes TRAIN from DOWN.
- TRAIN and DISABLE written while the core clock is gated are held in cd_reg until the gate passes an edge (`cd_reg.gated_ctrl`), so several TRAIN writes in one SLEEP reach cd_trn as one, and a TRAIN or DISABLE still held when the link domain is reset is lost with the state it would have changed. A RETRAIN written in SLEEP stays a pulse and is served by the retrain of the wake. A one-cycle strobe from a core-clock unit into the free-running `lclk` (the event counters of cd_reg, the flit counts of cd_pwr) would repeat while the gate is closed if it were high as the gate closed. The drain before SLEEP makes that unlikely, and nothing asserts it. A TRAIN written while a SLEEP handshake is committed retrains at once, where a RETRAIN waits, and no test covers that case.
- `train_sb_outage` shows the restart loop after a sideband outage only at some draws of its ranges (seeds 33 and 43 of 54 with `+RETRAIN` on the RTL before the mend), and its case without `+RETRAIN`, which writes TRAIN before the sideband is up, was not run on that RTL. The unit case `cd_trn.restart_outage` fails on it at every seed run (1 to 3). The step timer of cd_trn is cut in the proof, so its restart at every entry to step 1 is checked by the checker and in simulation only. `sleep_train_linkdown` raises QREQn 4,000 cycles after the wake request whether or not QACTIVE rose, because the specification does not say that a received LINK_DOWN raises QACTIVE. It rose in every run.
- `.ci/run` meets its 100 minutes on two cores (69.5 minutes, see the results table) since the APB driver of the testbench stopped using nonblocking assignments. Before, 76 to 79 percent of `perf record` samples of a top-level row went into the nonblocking-assignment commits that the 3,379 inlined calls of its task left behind. The driver now sets copies of the bus with blocking assignments and drives them from one process at the falling edge of `aclk`, so the bus changes at the same edges as before. On the same loaded machine `bringup_x16` seed 1, `random_mixed` seed 1, `retry_fer` seed 2 (`+FER=1e-2`) and `pm_residency` seed 2 (`+LOAD=5`) took 27.4 s of CPU together against 180.5 s, with identical logs, and the top-level build took 1,378 s against 1,365 s. The two-core run was measured once, and `make mutants` is now its longest step.
- `.ci/run` leaves out `make coverage`. The coverage figures come from the 1.1 run, and `make coverage` has not been run on the whole list since it started running the list itself.

- cd_pwr reads cd_trn as DOWN when `trn_pwr_lane_en` asks for no lane, which cd_trn does only in DOWN. A port of its own between the two units would be cleaner. The logic that must keep working in OFF outside the always-on aclk side (the OFF override synchronizer of cd_pwr on lclk and the OR of the port valids in cd_top) is named in the cd_pwr unit notes, and the repository has no power-intent file that records it.
- A sent flit now counts once its last beat has left cd_lan, two slots after the last pipeline stage with FEC on. At x4 with FEC on the transmitter's minimum idle time before STANDBY (8 cycles) only just covers that, because `tx_busy` does not include those two slots. `tx_flits_retrain` runs seeds 1, 6 and 8 with `+CUT=1`, which require flits cut at both dies, and seed 43 with `+CUT=0`, one of the four of seeds 1 to 400 (43, 85, 215 and 351) in which no retrain cuts a flit. Which seeds cut flits moves with the timing of the design, so `+CUT` makes a row fail when its seed no longer reaches its case.
- The link reset is released only once the `aclk` side has seen it, and with clocked cross resets each side of a `cd_async_fifo` must stay in reset for at least three cycles of the other side's clock. That holds for the lclk side in `cd_top` and is assumed in the bounded proof, not proved. The unit case `common.rst_sync_hold` checks the hold at random clock ratios in simulation.
