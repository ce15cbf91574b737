Design review
=============

The plan was reviewed independently before design work, with concrete cases worked through it step by step. A second review of the plan added the cases marked R2, the case marked F was found later, during design work, and the cases marked PI come from a review of the packer interface change (one message builder for every source, the next-message beat and the control-flit hold) after it landed. The cases marked RT come from a reading of the two latest cd_rtx changes (the width change reported done once the wire has switched, and the resync run restarted at a failed flit's verdict) against the specification, and an RT row without a fix gives the change we propose. Each row gives the failing case, its severity, the fix that went into the specification, and the test or run that covers it. The status column gives each row's result in ``make model`` and in the two-core ``.ci/run`` of the whole list (195 rows) that the README's measured results come from, with the make target that repeats it, and a known-fail row carries the reason given in the README's known issues. A later ``.ci/run`` on eight cores on the release RTL passed every row of the list again except the known-fail ``rd_throughput`` seed 1. The last ``.ci/run``, on the release tree with 217 rows, passed every row except its seven known-fail rows, of which only ``rd_throughput`` seed 1 is named in this table. An RT row names the single runs behind it instead, all with ``COVERAGE=0``. The case marked QP was found by a top-level test written for a gap that the README listed, and its row names the runs behind it in the same way. The cases marked VR were found by the top-level tests written from the specification before release 1.0.1, and their status comes from the ``.ci/run`` of that release. The cases marked FR come from a review of the Reed-Solomon FEC option before its design, and the case marked FI was found by the top-level tests when cd_fec was put into ``cd_top``. Their status comes from the ``.ci/run`` of the 1.1 tree. The cases marked CR come from a reading of the 1.1 release's crossings, resets, counters and sign-off, and their status comes from the ``.ci/run`` of the tree that mends them, except where a row names other runs.

.. list-table::
   :header-rows: 1
   :widths: 6 32 7 25 14 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-1
     - A 65-slot segment starts only when fully covered. With credits in one-byte slot units at most about 190 slots are in flight against a credit loop of about 240 slots at x16, so streams and 1 KiB writes top out near 74 to 80 percent, and a 32-flit receive buffer gives one class at most about 300 slots.
     - high
     - Credits are counted in 64-byte rows and charged in exact slots, each class has a dedicated allocation of one largest message, a shared pool is lent to busy classes, and the receive buffer is 48 flits.
     - ``pair_stream_x16``, ``wr_throughput``, ``credit_loop``
     - Pass in ``make test TEST=pair_stream_x16``, ``make test TEST=wr_throughput`` and ``make test TEST=credit_loop``.
   * - DR-2
     - Both directions narrow in the same window. Each sends its width LM and then only idle beats until the LM is acknowledged, while each owes the other an ACK it cannot send, so the link stalls until timeouts force a retrain, and the next window repeats it.
     - high
     - The width of every flit follows from its place in sequence order (LM flit, a fixed idle run, then the new width), and a replay at or before the LM goes back to the old width. The two directions change independently.
     - Murphi model ``cd_retry.m`` (width change both ways); top-level ``width_cross``
     - Pass in ``make test`` (``width_cross``, ``width_both`` and ``width_replay_lm`` in that ``.ci/run``) and in ``make model`` (``retry_width``, 5,575,123 states in 237 s). The earlier ``width_cross`` seed 1 failure came from cd_rtx reporting a width change done on the ACK of the LM alone, and the cd_rtx unit case ``loop_width_lanes`` shows it.
   * - DR-3
     - A credit-only control flit is corrupted. The receiver NAKs, the partner has nothing to replay and goes back to STANDBY, and the starved sender with an empty replay buffer waits for ever.
     - high
     - A NAK or a starved flag is answered by a control flit with the current ACK and credits, and a starved sender with an empty replay buffer repeats its starved flag every poll period.
     - Murphi model ``cd_retry.m``; ``retry_fer``; ``credit_update_lost``
     - Pass in ``make model`` (``retry_credit`` and ``retry_standby``), ``make test TEST=retry_fer`` (seven rows) and ``make test TEST=credit_update_lost``.
   * - DR-4
     - B responses queue behind R data in one class. A manager that holds RREADY low until its writes complete, with 64 writes outstanding, never sees the B that would release it.
     - high
     - B has no class and no credits and its own 64-entry queue in cd_upk, bounded by the 64 writes outstanding at cd_axs.
     - ``rready_block``, ``bready_block``
     - Pass in ``make test TEST=rready_block`` and ``make test TEST=bready_block``.
   * - DR-5
     - The width policy narrows an idle link to x4, so AR latency grows to about 30 cycles against 24, and it narrows the lightly loaded return direction of a one-way write stream, stretching the credit loop to about 82 cycles.
     - high
     - Load is the larger of the two directions over cycles with data queued or in flight, a window with no traffic never narrows, and a narrowed transmitter returns to x16 before STANDBY.
     - ``ar_latency`` and ``wr_throughput`` with the width policy enabled
     - Pass in ``make test TEST=ar_latency`` and ``make test TEST=wr_throughput``, whose seed 2 rows set ``+WPOL`` (21 cycles and 90.1 %). Note that ``SEED=2`` on the make line runs without ``+WPOL``.
   * - DR-6
     - One die's auxiliary reset also resets its link layer, but the partner retrains with its old sequence numbers, replay buffer and credits: livelock, credit overrun and AXI transactions that never complete.
     - high
     - Train requests carry a link-layer-reset flag, and if either die sets it both reinitialise and treat the event as link loss with SLVERR. The sideband opens with a RESET frame after its own reset.
     - ``reset_link_a``, ``reset_aux_a``
     - Pass in ``make test TEST=reset_link_a`` (with and without ``+RAM_SCRAMBLE``) and ``make test TEST=reset_aux_a``.
   * - DR-7
     - The partner reports it is quiescent for OFF, then its SoC issues a write just before the initiator accepts. The flits arrive after the initiator's last check and are dropped, or are cleared from the partner's replay buffer when OFF reinitialises the link.
     - high
     - The partner's acceptance commits it: it closes its request ports and turns new work into a wake request until the initiator enters the state or gives up, and it accepts only with an empty replay buffer.
     - ``qchan_traffic`` and ``qchan_traffic_off`` (AXI requests at the partner in every cycle around SLEEP and OFF requests, nothing lost); cd_pwr unit case ``work`` (work arriving at both dies around random requests)
     - Pass in ``make test TEST=qchan_traffic``, ``make test TEST=qchan_traffic_off`` and ``make test TEST=cd_pwr.work``. The two top-level tests print how many of their four requests were accepted but do not require any, so a run in which every request is denied still passes.
   * - DR-8
     - After a burst, surplus stream credits are released, so the next 4 KiB packet needs a credit return that wakes the partner's transmitter. Each wake then costs a second PHY wake time and STANDBY residency falls under 80 percent.
     - medium
     - Lent credits stay with the sender through STANDBY and are returned only on the receiver's reclaim request, and the last ACK of a burst goes out at once when incoming flits stop.
     - ``pm_residency``
     - Pass in ``make test TEST=pm_residency`` (86.8 % at die A and 90.6 % at die B at 5 % load).
   * - DR-9
     - Each 64-byte read response is one header and four data slots, three to a flit, so reads top out at 75 percent of line rate.
     - medium
     - An R message packs up to four segments of different reads under one header, 17 slots for four 64-byte reads.
     - ``rd_throughput``
     - Pass: ``rd_throughput`` seed 1, 85.4 % against 85 % with 3.79 reads per R message (``make test TEST=rd_throughput SEED=1``).
   * - R2-1
     - Die A is asked for OFF while idle and asks die B. While B's acceptance crosses the sideband (about 1,200 cycles), A's stream port takes a 4 KiB packet, which is acknowledged but waits in B's receive buffer behind a stalled m_axis. Both link domains then lose power with the packet.
     - high
     - The initiator closes its request ports before asking and reopens them on denial. Both dies also require empty receive buffers and idle output ports, and the initiator checks again after the partner accepts.
     - ``qchan_traffic``, ``qchan_stalled_sink``; cd_pwr unit case ``work``
     - Pass in ``make test TEST=qchan_traffic``, ``make test TEST=qchan_stalled_sink`` and ``make test TEST=cd_pwr.work``. No top-level test offers traffic at the initiator's own ports while its request is in flight. ``qchan_traffic`` loads only the partner, and ``qchan_stalled_sink`` sends its packet before the request, so the closing of the initiator's ports is exercised only by the unit case.
   * - R2-2
     - After link loss the source still offers the rest of a cut stream packet, which the far die then delivers as a complete packet; with several TIDs open only one was closed.
     - medium
     - Open packets are tracked per TID at both ends. The receiver closes each with a TKEEP-zero TLAST beat and logs it, and the sender discards the rest of each through its TLAST.
     - ``reset_link_a`` (stream checks)
     - Pass in ``make test TEST=reset_link_a``. The test waits until one packet (TID 9) is open at both ends before the reset and does not require a second TID to be open, so the case of several open TIDs is reached only when the seed leaves one.
   * - R2-3
     - A stream source pauses mid-packet waiting for a reply. No segment boundary occurs, so the beats stay in staging and the two dies deadlock on a healthy link.
     - high
     - A stream segment also closes when it holds at least one beat and no further beat has arrived for ``ST_FLUSH`` cycles.
     - ``stream_pause``
     - Pass in ``make test TEST=stream_pause``.
   * - R2-4
     - Sparse payloads with a zero byte at the start of a beat look like idle beats after a CRC error, so false flits follow each other and one error can reach eight consecutive errors and a retrain.
     - medium
     - After a CRC error the receiver resumes framing only after four successive zero-type beats, and the transmitter sends six idle beats before every replay.
     - ``retry_sparse``; cd_rtx unit case ``loop_errors`` (the bench checks the six idle beats before every replay in each loop case)
     - Pass in ``make test TEST=retry_sparse`` (no retrain) and ``make test TEST=cd_rtx.loop_errors``.
   * - R2-5
     - Waking on a received SYNC makes two idle dies wake each other without end when the idle timer is shorter than the round trip.
     - medium
     - SYNC is not a wake cause. Owed ACKs, credits and NAKs already wake a transmitter that has something to send.
     - ``wake_causes`` (die A, with an idle time of one cycle, must stay in STANDBY for 2,000 cycles while it receives only SYNC and control flits); ``pm_residency``; Murphi model ``cd_retry.m``
     - Pass in ``make test TEST=wake_causes``, ``make test TEST=pm_residency`` and in ``make model`` (``retry_standby``).
   * - R2-6
     - A plain ACK or credit control flit has type byte zero, which the receiver reads as an idle beat, so the ACK is lost and the sender replays until it retrains.
     - high
     - Type bits 1:0 give the flit kind (1 data, 2 control, 3 control with NAK), so zero is left for idle beats, and a NAK travels only in a control flit.
     - ``ack_only``; lane monitor check on every flit
     - Pass in ``make test TEST=ack_only``. The lane monitor fails a top-level row on any flit of kind zero, and 105 of the 107 top-level rows of that ``.ci/run`` passed (the other two are its known-fail rows).
   * - F-1
     - One bit error turns the type byte of a data flit to zero, and the flit's second beat also begins with a zero byte, so the receiver starts framing at the third beat. The window it takes holds the second half of that flit and the first half of the next one. Both halves carried CRC-32 from the same initial value, so the window passed both checks and its first eight bytes, which are payload, were read as a header.
     - high
     - The second CRC field continues the first: it is the CRC-32 of wire bytes 0 to 123 followed by 128 to 251. A window made of the halves of two flits then fails the second check. The byte 128 test of the discarding receiver, which guarded only control flits, was dropped.
     - ``frame_slip``
     - Pass in ``make test TEST=frame_slip``.
   * - PI-1
     - The R stager starts the next message only once the builder is low, and the builder holds a first beat until the beat behind it is queued. At each R message boundary cd_pck pops the last beat alone and then sees one or two cycles with nothing offered, so cd_pck_flit closes a short flit or a control flit starts in the gap. A one-row RD credit return counts as a large update and goes at once. Reads stay at 83.3 percent against 85.
     - medium
     - The R stager starts the next message with four beats of the current one left, and the builder offers a first beat without side slots a cycle earlier. cd_pck holds a short flit for at most three cycles while a class is between two messages of a stream. cd_rtx starts no control flit while cd_pck reports a message under way, except for an answer or with a full replay buffer, and large credit updates wait like small ones for at most 32 cycles.
     - ``rd_throughput`` seed 1 (reads per R message, slots per flit, control flits and the loaded round trip); cd_rtx unit case ``loop_clean``
     - ``rd_throughput`` seed 1 passes with 85.4 % against 85 % (``make test TEST=rd_throughput SEED=1``) since cd_pck fills every beat of a flit with what is buffered when the beat leaves and flags a busy class without credit for a largest message as starved, which cut the B to A control flits from 25 to 15. ``make test TEST=cd_rtx.loop_clean`` passes (seeds 1 and 7). Starved answers ride data flits, and the test prints the control flits by cause: 14 credit updates and one starved answer among the 15 from B to A.
   * - PI-2
     - The owner's round-robin weight is spent, and it offers a last beat with its next first beat. Another class offers its header for the first time in the same cycle, but its fit flag comes from the cycle before, so the join goes ahead and the owner's weight reloads. The other class then waits a full weight of messages.
     - low
     - Once the owner's weight is spent, a join is refused while any other source offers a header, eligible or not.
     - cd_pck unit case ``join_fair`` (fails on the RTL before the fix)
     - Pass in ``make test TEST=cd_pck.join_fair``. The run on the RTL before the fix was not repeated.
   * - PI-3
     - The partner asks for reclaim while ST streams below line rate. At an ST message boundary the source's valid drops for one to three cycles, ``pck_crd_busy`` goes low, and the release returns every lent ST row, so ST starves in mid-stream.
     - low
     - Each builder-fed source reports ``busy`` while it holds any part of a message not yet handed to cd_pck, and cd_pck counts such a class as busy toward cd_crd.
     - ``reclaim_streaming`` seed 7 with ``+WREADY=5 +GAP_PCT=20`` (fails on the RTL before the fix), seeds 1 and 2
     - Pass in ``make test TEST=reclaim_streaming`` (seeds 1, 2 and 7, no lent ST row released in mid-stream). ``SEED=7`` on the make line drops the row's plusargs. The run on the RTL before the fix was not repeated.
   * - RT-1
     - The receiver rearms its NAK on a run of four beats with a zero type byte, and the run now restarts at a failed flit's verdict but not at a good flit's. Beats 1 to 3 of a control flit, and of a data flit with few slots, have a zero type byte, so one idle beat after such a flit completes the run. For example, flit 0 is accepted and flit 2 arrives with no slots and one idle beat behind it. The run completes in the cycle of the gap verdict, the rearm takes priority over the flag that the NAK sets, and flit 3 draws a second NAK. A control flit and one idle beat after a gap flit, or after a CRC error (where the control flit is a shadow flit), have the same effect on the next gap flit. Retry in the interface specification asks for one NAK per error run, rearmed after four successive idle beats, and each extra NAK restarts the partner's replay from its oldest open flit.
     - medium
     - The NAK rearm counts idle beats only, outside every framed window, in a run of its own. The discard run of Beats and lanes is unchanged.
     - cd_rtx unit case ``rx_nak_once`` (six directed beat sequences into ``cd_rtx_rx``, with the NAK count the specification allows for each)
     - Pass in ``make test TEST=cd_rtx.rx_nak_once`` (seeds 1 and 2, in the test list). Before the fix seed 1 failed with two NAKs where one is due in three of the six sequences. Every cd_rtx row of the test list passes with the fix. ``loop_events`` seed 2 then failed its own NAK check, because the bench expected a NAK for a CRC error that fell in the same error run as a gap whose NAK had already gone out; the extra NAKs had hidden this, and the bench now clears its arm when a NAK goes out.
   * - RT-2
     - None found in the change that reports a width change done only after the wire has switched. The cases worked through were an ACK of the LM before the switch, an ACK during a replay that went back to the LM at the old width or in the cycle of a switch back, a retrain or link initialisation between the ACK and the report, a stale LM from cd_pck after a retrain, and STANDBY while the report waits. Once the ACK is in, no flit goes back to the old width, and the report needs the wire, the last pipeline slot and the fresh run at the new width. A retrain drops the change in cd_rtx, and cd_trn leaves its wait for the report when the link leaves ACTIVE, so with TIMEOUT and RETRAIN non-zero a lost ACK ends in a retrain rather than a hang.
     - none
     - None needed.
     - cd_rtx unit cases ``loop_width`` and ``loop_width_lanes``
     - Pass in ``make test TEST=cd_rtx.loop_width`` (seeds 1 and 4) and ``make test TEST=cd_rtx.loop_width_lanes`` (seeds 1, 2, 3 and 5, with 270 to 312 changes done and 33,389 to 40,494 beats checked against the lanes of a change already reported done). ``loop_clean``, ``loop_errors``, ``loop_events``, ``loop_nak_rearm`` and ``loop_ack_loss`` at the seeds of the test list and ``crc`` seed 1 pass as well.
   * - QP-1
     - The partner's auxiliary domain is held in reset, so nothing leaves the initiator's sideband queue of four frames. Each Q-Channel request adds a PWR_REQ and, on its deny, a PWR_ABORT. A later request found the queue full when its deny was due, and the deny waited for room to queue PWR_ABORT, so neither QACCEPTn nor QDENY came until the partner left reset. A request could also wait in RUN for room before closing its ports. Power states in the interface specification asks for a deny within four times QACCEPT of queuing PWR_REQ.
     - medium
     - The deny no longer waits for room. PWR_ABORT is owed and queued before the next PWR_REQ, a request closes its ports without room in the queue, and a quiet request whose PWR_REQ waits only for room counts as queued. PWR_DENY now carries the refused request's target and PWR_ABORT no payload.
     - top-level ``qchan_partner_reset`` (seeds 1 and 2, three requests per hold of the partner's reset, SLEEP and OFF)
     - Pass in ``make test TEST=qchan_partner_reset`` (seeds 1 and 2, every request denied 4,012 aclk cycles after QREQn at QACCEPT 1,000 and 8,012 at 2,000 when its PWR_REQ never reached the wire). Before the fix both seeds failed with one request per hold unanswered until the partner left reset. The 20 other Q-Channel, STANDBY and reset rows of the list and the cd_pwr unit rows pass with the fix, with coverage.
   * - VR-1
     - A transmit lane of die A dies during a SLEEP handshake, in SLEEP or during the wake. The wake runs ALIGN, MARKER and SYNC on the saved lane map, the partner's deskew never finishes behind the dead lane, and the training time-out restarts training with the link-layer-reset flag set, so both transmitters restart at sequence 0 with flits in their replay buffers and no link loss.
     - high
     - After ALIGN settles on a wake, a die checks that every receive lane that passed the last lane test has locked again, and MARKER and SYNC together are limited to 2,047 cycles. Either failure starts a retrain with the lane test, which keeps the link layers. A training time-out or a map with no usable width no longer sets the link-layer-reset flag, so only a reset or a link loss sets it.
     - top-level ``event_sleep_lane`` seeds 1 to 3, and seeds 4 and 5 with ``+QUEUED`` (AXI and stream work queued at both dies through the wake); cd_lan unit case ``sleep_dead`` (seeds 12 and 13)
     - Pass in ``make test`` of the 1.0.1 ``.ci/run``, with every wake ACTIVE again 8,914 to 9,472 cycles after it began, sequence numbers kept and no link-layer reset. Before the fix every seed failed.
   * - VR-2
     - Die A asks for SLEEP while both directions run at x8. B accepts and then sends a width LM for its idle return, A enters SLEEP with that flit unacknowledged, and B times out twelve times on an undamaged link. In the round where B asks, A retrains on its timeouts and never follows B into SLEEP.
     - high
     - The width is held from QREQn at the initiator and from the arrival of PWR_REQ at the partner until the handshake ends. The initiator sends PWR_REQ only once its receive direction is back at the trained width, and a die that has accepted sends no new data flit.
     - top-level ``event_sleep_width`` seeds 1 and 2 (no width LM between PWR_REQ and the answer, no data flit after PWR_ACCEPT, CD_TIMEOUTS zero on both dies)
     - Pass in ``make test`` of the 1.0.1 ``.ci/run``. Before the fix both seeds failed with 13 to 15 width LMs after PWR_REQ and CD_TIMEOUTS at 4 and 6.
   * - VR-3
     - With WPOL_EN set the width LM of an idle return counts as load, so the window after the return narrows an idle link again and the link swings between x16 and a narrow width.
     - low
     - Flits that carry a width LM count as no load in the width policy, on both the transmit and the receive side.
     - top-level ``event_sleep_width`` (an idle link at the register defaults stays at x16 for four windows); ``width_policy`` keeps its figures
     - Pass in ``make test`` of the 1.0.1 ``.ci/run``. The swing was not reproduced at the register defaults on the RTL before the fix, only with the thresholds the test used to raise. A credit-release LM flit still counts as load, and a width LM flit that also carries data counts as none.
   * - VR-4
     - A RETRAIN is written on the partner after PWR_REQ began. The initiator enters SLEEP while the partner trains, and the two stay apart until the initiator exits.
     - medium
     - A die is committed once it has sent PWR_ACCEPT (the partner) or received it (the initiator). A retrain on a die that is not committed ends the handshake with PWR_ABORT or PWR_DENY and QDENY, and a retrain on a committed die is held and served by the retrain of the exit from SLEEP.
     - top-level ``event_qchan_retrain`` seeds 1, 2, 11, 12 and 16 (nine SLEEP requests each, RETRAIN on the initiator before PWR_REQ, between PWR_REQ and PWR_ACCEPT and 0 to 2,000 cycles after its commitment, and on the partner before, just before, during and after PWR_REQ, both dies in the same state within the stated bound); cd_pwr unit case ``retrain`` (seeds 1 and 2)
     - Pass (the rows of ``make test``). Before the fix seeds 1 and 2 of the earlier three-point test failed. Every RETRAIN on the committed initiator lands before its QACCEPTn, and a write within 160 ns of a commitment may end either way.
   * - VR-5
     - RREADY or BREADY is held low at ``s_axi``. A tag is freed when its response enters the two-entry R or B queue, so the port accepts 130 reads or 66 writes against 128 and 64.
     - medium
     - Each half of cd_axs counts transactions from the address handshake to the RLAST or B handshake in a register, and ARREADY or AWREADY stays low at the limit.
     - top-level ``axi_limits`` seed 1; cd_axs unit case ``loss_full``; checker assertions ``a_rd_limit`` and ``a_wr_limit``
     - Pass in ``make test`` of the 1.0.1 ``.ci/run``, 64 AWs with BREADY low and 128 ARs with RREADY low. ``wr_throughput``, ``ar_latency`` and ``rd_throughput`` keep their figures.
   * - VR-6
     - The specification did not say whether eight errors or timeouts in a row span a retrain that the unit did not request, nor when a receiver's own retrain request ends its framing, so ``CD_CRC_ERRS`` could not be checked exactly.
     - low
     - Every retrain clears the receiver's error run and the transmitter's timeout run on both dies. A receiver whose own error run requests the retrain frames nothing after the failed flit that completes the run.
     - top-level ``reg_counters_lane`` seed 9 with ``+FAIL_LANE=6`` (CD_CRC_ERRS against the lane monitor's count, with no allowance); cd_rtx unit rows
     - Pass in ``make test`` of the 1.0.1 ``.ci/run`` (108 counted, 108 expected).
   * - FR-1
     - A lone AR at x16 with FEC on waits for its whole window to be decoded and corrected before cd_rtx_rx checks it, about 27 cycles against 24, and the round trip grows by about 18 cycles.
     - high
     - A fast path hands beats on as they arrive, with the syndromes computed beside them, and only a window with a non-zero syndrome and the beats behind it up to the next idle beat take the correction path. The beat-3 parity is finished in the stage that inserts the second CRC field.
     - cd_fec unit cases ``encode`` (one added cycle with FEC on, none with FEC off), ``b2b`` and ``burst`` (back-to-back windows through the correction path); top-level ``ar_latency`` seed 1 with ``+FEC``
     - ``ar_latency`` with ``+FEC``: 23 cycles at every gap against 24, and 21 with FEC off as before, in the ``.ci/run`` of the 1.1 tree.
   * - FR-2
     - A lone data flit takes one bit error in bit 0 of its type byte. The receiver frames nothing and the flit waits for the replay timer although the code could correct it.
     - medium
     - With FEC on, a beat with a zero type byte and at least two set bits in bytes 1 to 7 also opens a window. An error that gives an idle beat a non-zero type byte is left as a stated residual rate.
     - cd_fec unit case ``idle`` (seeds 1 to 3, FEC on and off); top-level ``fec_type_err`` seed 1 (one bit error in the type byte of a lone flit, four rounds); ``fec_ber`` prints the framing losses
     - ``fec_type_err`` passes: every round corrected with CD_FEC_CORR up by one and no replay, NAK or CRC count. ``fec_ber`` at 1e-5 and 1e-4 counted no framing loss in its run.
   * - FR-3
     - One bit error on one lane in the first zero-word cycle of a STANDBY entry keeps the receiver in data mode a cycle longer, the descrambled zeros open a window, and its last beats swallow the first flit after the next wake.
     - medium
     - A window still open when the receiver leaves data mode is dropped without a count, and with FEC on the zero words are recognised within a small Hamming distance.
     - cd_fec unit case ``mode_end`` (seeds 1 and 2); cd_lan unit case ``bad_zero`` seed 19 with and without ``+FEC`` (the error in the first zero-word cycle); cd_rtx unit case ``rx_fec`` (the open window dropped when data mode ends, FEC off included); top-level ``pm_residency`` seed 2 with ``+LOAD=5 +FEC +BER=1e-5``
     - All pass on the 1.1 tree. With FEC on, ``bad_zero`` ends data mode in the cycle of the bad zero word. ``pm_residency`` gives 86.2 and 90.2 percent with an exposed wake of 2 cycles at worst over 8 wakes.
   * - FR-4
     - At 1e-5 on sixteen loaded lanes a saturating 32-bit CD_FEC_CORR would stick at all ones after about half an hour.
     - low
     - Both FEC counters wrap like the other counters.
     - cd_reg unit case ``fec`` (both counters through a wrap); top-level ``reg_counters_fec`` seed 1 (both counters on both dies against the lane monitor)
     - Pass on the 1.1 tree: 216 symbols and 4 and 2 windows, equal to the monitor's counts.
   * - FR-5
     - galois rejects RS(32,30) over GF(2^8), and its systematic form puts parity last while the CRC bytes of codewords 4 to 7 follow their parity bytes on the wire.
     - low
     - The code is RS(255,253) shortened to 30-symbol messages, and each codeword's symbol order is its covered bytes in wire order followed by its parity bytes.
     - cd_fec unit test against galois (every single-symbol error position of every codeword, double errors, errors in parity and CRC bytes); SymbiYosys tasks ``cd_fec_dec`` (any message, any position, any non-zero value is corrected) and ``cd_fec_syn``
     - Pass in ``make test`` and ``make formal`` of the 1.0.1 ``.ci/run``.
   * - FR-6
     - The plan claimed the credit loop stays under 64 cycles with a round trip 18 cycles longer, but the loop is the round trip plus delivery, about 82 cycles.
     - low
     - With the fast path of FR-1 the round trip grows by a few cycles only, and a corrected window costs at most eight cycles more.
     - ``credit_loop`` seed 1 with ``+FEC``
     - Pass on the 1.1 tree: 29.8 cycles mean and 30 worst against 64 (27.9 and 28 with FEC off).
   * - FI-1
     - With FEC on the packer fills 14 slots and a message that does not fit goes on at slot 0 of the next flit, but the unpacker still walked 15 slots and took the zeroed slot 14 as the next slot of that message. Every message that crossed a flit boundary arrived shifted, so stream, raw and AXI data were wrong at the far port from the first long message on.
     - high
     - cd_upk takes the FEC mode and skips slot 14 with it, as cd_pck does. The specification's Flits section says that slot 14 carries no message with FEC on and that the receiver skips it.
     - cd_upk unit rows ``random`` seed 7 with ``+FEC`` and seed 12 with ``+FEC +FLITS=8000``; every ``+FEC`` row of the top-level list
     - Found by ``credit_loop`` and ``pair_stream_x16`` with ``+FEC`` once cd_fec was in ``cd_top``. ``cd_upk.random`` seed 7 with ``+FEC`` fails without the fix. Every ``+FEC`` row passes on the 1.1 tree.
   * - CR-1
     - Die A requests OFF and work waits at ``s_axi`` of either die. At the exit the port block reaches ``lclk`` through a synchronizer that the link-domain reset clears to open, so for two cycles after the release ARREADY and AWREADY are high, and the read and write taken in them are answered with SLVERR while the link trains.
     - high
     - The P3 override of the Q-Channel handshake crosses into ``lclk`` on a synchronizer of its own, reset by ``arst_n`` only, and holds the ports closed through the exit. After ``lrst_n`` alone the ports stay open from the first cycle.
     - top-level ``off_exit_ports`` (seed 1, and seed 2 from die B); cd_pwr unit case ``off_exit`` (seeds 1 and 2)
     - Pass in ``make test`` of the ``.ci/run`` of the mending tree, and fails on the 1.1 RTL (doc/verification.rst, Tests).
   * - CR-2
     - DISABLE is written on a die in SLEEP. The wake takes cd_trn DOWN, which no partner message reports, and that die waits after the exit for a link-up that never comes, so its ports stay closed.
     - high
     - After the exit the handshake also reopens the ports when cd_trn returns to DOWN after leaving it on the wake.
     - top-level ``sleep_disable`` (seeds 1 and 2, DISABLE on either die); cd_pwr unit case ``sleep_disable`` (seeds 1 and 2)
     - Pass in ``make test`` of the ``.ci/run`` of the mending tree, and fails on the 1.1 RTL (doc/verification.rst, Tests).
   * - CR-3
     - The partner's ``arst_n`` falls after it acknowledged a remote request and before its REG_RESP. Nothing sends the request again, and GO stays BUSY until our own reset.
     - high
     - cd_sbd tells cd_reg of a RESET frame from the partner when no register request is still held, and an access whose request has left then ends with ERR. The specification states the rule in Registers.
     - top-level ``reg_remote_reset`` (seed 1 a read, seed 2 a write); cd_reg unit case ``partner_reset``; cd_sbd unit case ``aux_resets``
     - Pass in ``make test`` of the ``.ci/run`` of the mending tree, and fails on the 1.1 RTL (doc/verification.rst, Tests).
   * - CR-4
     - At x8, x4, or x16 with no spare in use, the transmit lanes outside the lane map ask for P0 in ACTIVE.
     - medium
     - cd_trn asks for P0 only on the lanes of the current map in ACTIVE and SLEEP, for every lane during training, and for none in DOWN.
     - top-level ``lane_idle_power`` seed 1; cd_trn unit case ``lanes`` (seeds 1 to 3)
     - Pass in ``make test`` of the ``.ci/run`` of the mending tree, and fails on the 1.1 RTL (doc/verification.rst, Tests).
   * - CR-5
     - A stream segment stays open past ST_FLUSH while the descriptor queue is full, and a segment closes early while a beat already taken at the port waits behind a full staging RAM during a replay.
     - low
     - The quiet count is kept at the stream port and stops while a beat is offered. A beat that comes after the quiet time carries a flag that closes the open segment in the stager.
     - top-level ``stream_flush`` seed 1; cd_stm unit cases ``quiet_queue_full`` and ``quiet_held_beat`` (seeds 1 and 2)
     - Pass in ``make test`` of the ``.ci/run`` of the mending tree, and fails on the 1.1 RTL (doc/verification.rst, Tests).
   * - CR-6
     - A retrain stops cd_lan after it took beat 0 of a data flit. CD_TX_FLITS counts the cut flit, and again when it is replayed.
     - low
     - Sent flits, NAKs and replays count once the last beat of the flit has gone to the lanes, and not when a retrain or a stop of the transmitter cuts it.
     - top-level ``tx_flits_retrain`` seed 1; cd_rtx unit case ``loop_cut`` (seeds 1 and 2)
     - Pass in ``make test`` of the ``.ci/run`` of the mending tree, and fails on the 1.1 RTL (doc/verification.rst, Tests).
   * - CR-7
     - CD_PWR_CFG.STANDBY_EN is cleared on a live link in the cycle in which the STANDBY machine leaves its idle wait, so two of its flops take different values, and the transmitter stays off in ON.
     - medium
     - The bit passes through a synchronizer in cd_pwr.
     - structure (``u_standby_en_sync``); cd_pwr unit case ``standby``, whose monitor now follows the synchronized bit
     - No simulation shows this race. The structure and the named checks are in the ``.ci/run`` of the mending tree.
   * - CR-8
     - The handshake-busy decode, the link-up decode and the receive-width compare feed synchronizers and can glitch through a value they never take, for example through ST_RUN between two handshake states.
     - medium
     - Every synchronizer input in cd_pwr comes from a flop on its source clock. The hold is the port-block flop, which a checker assertion ties to every state but RUN.
     - structure; cd_pwr checker assertions on the block against the handshake state and on the registered decodes
     - No simulation shows this race. The structure and the named checks are in the ``.ci/run`` of the mending tree.
   * - CR-9
     - ``lrst_n`` falls inside a sampling window of the link half of cd_reg or of the ``aclk`` output register of cd_sbd, whose own resets come from ``arst_n`` only, so a counter or a sideband frame settles at a mixed value.
     - medium
     - Flops outside the link reset take link-domain signals only through ``cd_sync`` or through a ``cd_async_fifo`` whose cross resets are clocked, and the link reset is released only once the ``aclk`` side has seen it.
     - structure; cd_async_fifo checker assertion that its ports change only at their own clock edge or reset; common unit case ``async_fifo_clocked``; formal task ``cd_async_fifo.clocked`` (bounded, depth 40); the reset rows of the top-level list
     - No simulation shows this race. The structure and the named checks are in the ``.ci/run`` of the mending tree.
   * - CR-10
     - The layout check took path 0 of an unsorted path search, which OpenSTA fills from the asynchronous group first, so it reported recovery and removal slack as setup and hold.
     - high
     - The check takes the worst path of every group sorted by slack and judges data setup and hold, recovery and removal apart at each corner.
     - ``make pnr`` of cd_crd, cd_upk_bq and the three cd_upk readers with the corrected check (doc/synthesis.rst, Layout)
     - Run as named, with the figures in the synthesis notes.
   * - CR-11
     - The port budgets of the cd_rtx halves, of the cd_upk parser against its B queue and of the two cd_lan receive blocks let both sides of a port spend more than one period together.
     - medium
     - Every port between two blocks of a unit gets a split point from the assembled unit, with the receiver's input delay and the driver's output delay adding up to the period.
     - ``make synth UNIT=<unit> SUB=<block>`` of the split blocks (doc/synthesis.rst, Sub-blocks)
     - Run as named, with the figures in the synthesis notes.
   * - CR-12
     - The ``lclk`` and ``aclk`` paths were cut as asynchronous clock groups, so nothing bounded the skew of a Gray pointer or of a toggle-qualified bus.
     - medium
     - Register paths between the two clocks get a maximum delay of one ``lclk`` period with the clock latency ignored and no hold check.
     - ``make synth UNIT=cd_pwr``, ``cd_sbd`` and ``cd_reg`` (crossings 1,789 to 1,894 ps of slack); no two-clock unit has been laid out under the bound
     - Run as named, with the figures in the synthesis notes.
