Design review
=============

The plan was reviewed independently before design work, with concrete cases worked through it step by step. A second review of the plan added the cases marked R2, the case marked F was found later, during design work, and the cases marked PI come from a review of the packer interface change (one message builder for every source, the next-message beat and the control-flit hold) after it landed. The cases marked RT come from a reading of the two latest cd_rtx changes (the width change reported done once the wire has switched, and the resync run restarted at a failed flit's verdict) against the specification, and an RT row without a fix gives the change we propose. Each row gives the failing case, its severity, the fix that went into the specification, and the test or run that covers it. The status column gives each row's result in ``make model`` and in the two-core ``.ci/run`` of the whole list (195 rows) that the README's measured results come from, with the make target that repeats it, and a known-fail row carries the reason given in the README's known issues. A later ``.ci/run`` on eight cores on the release RTL passed every row of the list again except the known-fail ``rd_throughput`` seed 1. The last ``.ci/run``, on the release tree with 217 rows, passed every row except its seven known-fail rows, of which only ``rd_throughput`` seed 1 is named in this table. An RT row names the single runs behind it instead, all with ``COVERAGE=0``. The case marked QP was found by a top-level test written for a gap that the README listed, and its row names the runs behind it in the same way.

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
     - Known-fail: ``rd_throughput`` seed 1, 83.4 % against 85 % with 3.83 reads per R message (``make test TEST=rd_throughput SEED=1``).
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
     - Known-fail: ``rd_throughput`` seed 1, 83.4 % against 85 % (``make test TEST=rd_throughput SEED=1``). ``make test TEST=cd_rtx.loop_clean`` passes (seeds 1 and 7).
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
