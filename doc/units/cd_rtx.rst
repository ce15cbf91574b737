cd_rtx retry unit
=================

cd_rtx sits between the packer and the lanes. On the transmit side it numbers every data flit from cd_pck, keeps its payload in a 32-flit replay SRAM until a cumulative ACK from the partner covers it, builds the wire flit with the current header and both CRC fields, and replays from the oldest unacknowledged flit after a NAK or a replay timeout. On the receive side it frames flits from the lane beats, checks both CRC fields, accepts only the next sequence number and streams accepted payloads to cd_upk. The receiver tells the transmitter which ACKs and NAKs it owes, and the transmitter carries them in the next header or, when no data flit goes out, in a control flit.

The unit is split into ``cd_rtx_tx`` (sequencer, replay buffer, transmit pipeline), ``cd_rtx_rx`` (framer, CRC check, staging buffer, delivery) and ``cd_rtx_crc`` (the two-stage CRC engine, used once on each side), with ``cd_rtx`` joining them.

Transmit path
-------------

A sequencer picks one flit at a time at a flit boundary, then issues its four beats in four consecutive pipeline slots. The choice at a boundary, highest first:

1. a NAK control flit (kind 3), when the local receiver owes one;
2. the next replay flit, once at least six idle beats have gone out since the last flit beat, for the first flit of a replay;
3. a new data flit from cd_pck, when the replay buffer has a free entry;
4. an ACK-only control flit (kind 2), when one is due (see below);
5. an idle beat.

The pipeline advances only in cycles in which ``lan_rtx_ready`` is high, so every pipeline slot is one wire beat, and an empty slot reaching cd_lan becomes exactly one idle beat. This is what lets the sequencer count the idle gap before a replay, and it keeps the four beats of a flit together on the wire at every width. ``lan_rtx_ready`` is used only as this enable, and it reaches ``rtx_pck_ready`` and ``rtx_crd_hdr_sent`` combinationally through it.

=========  ==================================================================================
Stage      Work
=========  ==================================================================================
S0         flit choice, ``rtx_pck_ready``, replay SRAM write of a new beat, SRAM read for a replay
S1         payload from cd_pck or from the SRAM, header insert, wire beat mapping, CRC stage 1
S2         CRC stage 2, CRC field insert on beats 1 and 3
S3         output register, ``rtx_lan_valid`` and ``rtx_lan_data``
=========  ==================================================================================

A beat taken from cd_pck at one clock edge leaves for cd_lan three ``lan_rtx_ready`` cycles later, which is three ``lclk`` cycles at x16. Flits go out back to back with no idle beat while cd_pck keeps a payload waiting.

Each wire beat is built from the current payload beat and the one before it, because the payload skips the first CRC field. The header (type, sequence number, ACK, credits) is taken in S1 from the live ``crd_rtx_*`` inputs and the local receiver, so a replayed flit carries the current ACK and credits, and its CRC is computed afresh.

Replay buffer
~~~~~~~~~~~~~

The replay buffer is one ``cd_ram_1r1w`` of 128 rows of 512 bits. A data flit with sequence number ``s`` occupies rows ``4*s[4:0]`` to ``4*s[4:0]+3``, one per cd_pck beat, so the sequence number is the buffer index and no free list is needed. Only payload beats are stored, because header and CRC are rebuilt on every transmission.

The transmitter keeps the next sequence number and the last acknowledged one (``CD_SEQ_INIT`` and ``CD_ACK_INIT`` after link initialisation). A received ACK frees entries only if it lies within the open window, that is between the last ACK and the newest flit sent, and stale or out-of-window values are ignored. A new flit is taken only while fewer than 32 flits are open.

CRC
~~~

Each CRC field covers 124 new bytes: a whole beat (beat 0 or 2) and the first 60 bytes of the next one. The first field starts from zero, and the second continues the first over the second half, so it equals zlib's ``crc32(crc1, bytes 128 to 251)``. CRC-32 is linear, so the first field is a fixed XOR network over beat 0, another over beat 1, and a constant (the CRC of 124 zero bytes). The second field is the same sum over beats 2 and 3 XOR a constant 32x32 matrix applied to the first field, which carries that value across 124 zero bytes.

Stage 1 registers eight partial parities per CRC bit, and stage 2 folds them with the first beat's sum. When the first field leaves stage 2 we also register the matrix applied to it, and that value is folded into the sum of beat 2 when it is stored. The output of the second field therefore goes through the same gates as the first, and the matrix sits on a path of its own between two registers. Both halves share one pair of XOR networks and one matrix.

The two beat masks and the matrix are a constant table in ``cd_rtx_crc_table.vh``, written by ``cd_rtx_crc_table.py`` from Python's ``zlib.crc32``. Run ``python3 cd_rtx_crc_table.py > cd_rtx_crc_table.vh`` in ``rtl/cd_rtx`` to regenerate it.

Receive path
------------

The framer has three states. In HUNT a beat with a non-zero type byte starts a flit, and the next three beats complete it. After a CRC error the framer goes to DISCARD until four beats in a row have a zero type byte, then hunts again. A run of four zero-type beats can only end on an idle beat, because beat 0 of a flit is never zero, so the framer always resumes at a flit boundary.

The zero-type run restarts in the cycle of every failed window's verdict, shadow flits included, and counts only the beats that arrive from then on, which are the beats after the failed flit. The flit's own trailing beats must not count. Beats 1 to 3 of a control flit, and of a data flit with few slots in use, all have a zero type byte, so if they counted, a single idle beat after such a flit would end the discard and rearm the NAK. For example, take three damaged control flits sent with one idle beat between each. With the restart the receiver judges the first, finishes the other two as shadow flits and sends one NAK. Without it each flit would be judged and add one to the error run, although the retrain rule counts such a run once until the replay after it.

While discarding we keep framing, and every flit taken then is a shadow flit. The bad verdict comes two beats after the flit ends, so a flit that the framer started in those two beats is finished as a shadow flit too. A shadow flit goes through the CRC stages like any other and is counted as a CRC error when a field fails, but it is never delivered, never sorted by sequence number, and never adds to the error run or makes a NAK owed. Only a shadow control flit with both CRC fields good is used, and its header goes to cd_crd and the transmitter like any good header. This is what lets two NAKs that cross each start their replay. Without it each NAK arrives while the receiver is discarding after its own error, and both sides wait for the replay timer.

A flit start can be missed when a bit error turns a type byte to zero. If the next beat also has a zero type byte, the framer then starts two beats late, on a window that holds the second half of one flit and the first half of the next. Each half of such a window carries a CRC that matches it, but the second field was computed from the CRC of another first half, so the window fails the second check. Windows one or three beats off fail the first check as well. The receiver needs no other test, for a shadow flit or a normal one.

Each taken beat enters the CRC engine, and payload beat ``b`` is written to a four-row staging ``cd_ram_1r1w`` once wire beat ``b+1`` has arrived (the last one a cycle after the flit). The flit is judged in the cycle after its second CRC field is computed. Row 0 is read in that same cycle, ahead of the verdict, so an accepted payload reaches cd_upk as four beats on consecutive cycles starting the next cycle. The staging buffer needs only four rows, because a row is always read before the next flit can overwrite it.

======================  ==========================================================
Beat 0 arrives          cycle 0
Beat 3 arrives          cycle 3
CRC stage 2, verdict    cycle 4, also the read of row 0
``rtx_upk`` beats 0-3   cycles 5 to 8
======================  ==========================================================

``rtx_crd_credits``, ``rtx_crd_starved`` and ``rtx_crd_reclaim`` come from a header register that is reset to zero, so they are known while ``rtx_crd_hdr_valid`` is low. A flit with a good CRC gives a ``rtx_crd_hdr_valid`` pulse with its credits, starved flags and reclaim bit, and its ACK (and NAK) goes to the transmitter. A good data flit is then sorted by ``d = seq - expected`` modulo 256:

==========  ====================  ================================================
``d``       Meaning               Action
==========  ====================  ================================================
0           next in order         accepted, forwarded, ACK advances
128 to 255  duplicate             dropped, ACK owed
1 to 127    gap                   dropped, NAK owed unless one is already out
==========  ====================  ================================================

A CRC error also makes a NAK owed unless one is already out. A shadow flit never makes one owed. The receiver sends one NAK per error run and rearms when the expected flit is accepted, while ``trn_link_up`` is low for a retrain, or when four idle beats in a row have arrived. Idle beats here are beats outside every framed window, so the trailing zero-type beats of a control flit or of a sparse data flit do not count, and a gap flit followed by a control flit and one idle beat does not rearm. This run is kept apart from the zero-type run that ends a discard. A lost NAK is covered by the partner's replay timer, and the idle-run rearm keeps a replay that arrives garbled (at a stale width) from going unanswered.

ACKs, NAKs and control flits
----------------------------

Every transmitted header carries the current cumulative ACK. The ACK is owed when it differs from the value last sent, or when a duplicate arrived since the last header. A control flit goes out only when no data flit does, and only when something is owed:

* a NAK, at once, with the highest priority;
* a received NAK, at once, answered with the current ACK and credits;
* a received starved flag, answered with the current ACK and credits;
* a credit update, while ``crd_rtx_owed`` is high (cd_crd raises it at once when a class is owed at least a largest message in rows, and otherwise after the coalescing time for a few freed rows, for a starved answer and for its poll timer);
* an owed ACK, after it has been owed for ``cfg_ack_coalesce`` cycles (zero means at once), or at once when the first idle beat follows a received flit, so the last flit of a burst is acknowledged quickly.

The last three wait while ``pck_rtx_pending`` is high and the replay buffer has room, because a source has a message under way and its data flit will carry the ACK and credits. Without the hold, cd_rtx filled every short gap between the packer's flits with a control flit, which pushed the next data flit back by four beats. A large credit update waits too. A largest RD message is one row, so every AR that the far side consumes makes an RD update large, and when these went at once a control flit could start at every R message boundary. The hold ends after 32 cycles of owing (the coalescing counter), so that a source that stalls inside a message cannot keep an ACK or a grant from the partner until its replay timer runs out. With the replay buffer full no data flit can start, so nothing is held. Only the first two items start a control flit while a message is under way.

Starved answers used to go at once as well. Every data flit header carries the answer anyway, so now it waits for one like an owed update, and the interface specification bounds it at the lanes. In ``make test TEST=rd_throughput SEED=1`` die B still sent 25 control flits among 612 flits to die A after this change, the same count as before, so those flits go at boundaries where no data flit is on its way (nothing pending in cd_pck, a full replay buffer, or 32 cycles without a flit), and not for starved answers. Which of these it is has not been measured yet. In the unit the flag's header leaves within the hold plus the flit in progress and the pipeline, at most 56 cycles at x4, and ``tb_cd_rtx`` checks that bound for every starved flag it sends.

The transmitter does not tell a large credit update from a small one, because cd_crd makes that choice when it raises ``crd_rtx_owed``. The answer to a starved flag is tracked here, from the received header, and cd_crd raises ``crd_rtx_owed`` for it too, which the hold treats the same way.

Any header that leaves, data or control, settles everything owed up to that point. ``rtx_crd_hdr_sent`` pulses in the cycle in which S1 samples ``crd_rtx_credits``, ``crd_rtx_starved`` and ``crd_rtx_reclaim`` for a header that moves on towards the lanes, and cd_crd drops ``crd_rtx_owed`` after it. A header sampled in the cycle before the link goes down is lost with the flushed pipeline, and the next header or cd_crd's poll timer repairs the missed update. Because both coalescing counts restart on every header, an ACK and a few credit rows owed together leave in one control flit.

Replay, timeout and retrain
---------------------------

A replay is started by a received NAK (after its ACK has been applied), by the replay timer, or by the link going down. The transmitter finishes the flit in progress, waits for six idle beats and then resends every open flit in order from the oldest. New data waits until the replay is done. A NAK or timeout during a replay starts it again from the oldest open flit, with a new idle gap. An ACK that arrives during a replay moves the replay forward past the flits it covers. If open flits are left, the next one waits for a new run of six idle beats, because the far side cannot tell such a skip from the start of a replay, and if none are left new flits follow at once. The skip is not counted as a replay started.

The replay timer counts ``lclk`` cycles while flits are open and the link is up, and is cleared by ACK progress, by a received NAK and by its own expiry. After ``cfg_replay_timeout`` cycles it starts a replay. ``cfg_retrain_thresh`` consecutive timeouts without ACK progress, or that many CRC errors in a row among the flits the receiver judges (shadow flits neither add to the run nor end it), give a one-cycle ``rtx_trn_retrain`` pulse. Zero in either field turns the timer or the retrain request off. Both runs are cleared while ``trn_link_up`` is low, so every retrain starts them afresh, whichever side or unit asked for it.

When the receiver's own run asks for the retrain, it sets ``rx_stopped`` in the cycle after the verdict and takes no beat until ``trn_link_up`` falls. The flit that ended the run is then the last one framed and counted in ``CD_CRC_ERRS``. A flit whose first beat arrived in the verdict cycle is cut there and never judged. Without the stop the framer kept judging flits for the few cycles cd_trn needs to leave ACTIVE, and the count depended on that delay, which a testbench cannot see at the lanes.

While ``trn_link_up`` is low the pipeline is flushed, a flit that was cut is not finished on the wire, a pending NAK is dropped and the receiver hunts from the next flit. A new data flit that cd_pck had started is still taken whole into the replay buffer. Sequence numbers, the replay buffer and ACK state are kept, and when the link comes back the transmitter replays every open flit after six idle beats. ``trn_link_init`` instead returns every sequence number, pointer, owed flag and counter to its initial value, drops a flit in progress including one from cd_pck, and stops any delivery to cd_upk.

Width change
------------

The transmitter gives every data flit a width from its place in sequence order, as the interface specification asks. cd_pck marks the payload that carries a width LM (``pck_rtx_wlm`` with beat 0), and when that flit is numbered we record its sequence number, keep the width used so far as the old width and take the new one from ``trn_rtx_width``. Flits up to and including the LM go out at the old width and later ones at the new width. A replay that starts at or before the LM therefore goes back to the old width, re-sends the LM and switches again after it. Once a cumulative ACK covers the LM and the wire has switched to the new width, ``rtx_trn_wlm_done`` pulses and only the new width is left. The wire has switched when the last pipeline slot carries the new width and the six idle beats after the switch have gone out. cd_trn lowers the run width on that pulse and takes the lanes above a narrower width to P1, and an ACK of the LM can arrive before the switch, or while a replay that went back to the LM is sent at the old width. If we reported the change on the ACK alone, a control flit or a replayed flit at the old width could go out on lanes that are already leaving data mode. The unit case ``loop_width_lanes`` checks that no beat goes out wider than a change already reported done.

The width on the wire (``rtx_lan_width``) is a tag that travels with every pipeline slot, so cd_lan sees it change exactly at a beat boundary. When the next flit in sequence order needs another width, the sequencer holds it back, lets 16 idle beats go out at the current width and then switches the tag on an idle slot. After a switch no flit of any kind starts for six idle beats, so the far receiver has resynchronised on the new lanes and is hunting when the next flit arrives. Control flits go out at the current wire width (rule M-3 of the retry models), but never while a switch is due. The far receiver changes its lane gearbox in the idle run after the LM flit and expects nothing else there, so an owed NAK or control flit waits up to 16 idle beats plus the six after the switch. The checker asserts that no flit starts while the next one needs another width (``a_idle_until_switch``).

========================================  ==========================================================
Case                                      Behaviour
========================================  ==========================================================
``pck_rtx_wlm`` while a change is open    ignored, because cd_trn starts one change at a time
``trn_rtx_width`` equal to the current    the LM changes nothing (a stale LM left in cd_pck after a
                                          retrain)
link down or ``trn_link_init``            the change is dropped and both widths follow
                                          ``trn_rtx_width``
========================================  ==========================================================

``rtx_pwr_tx_busy`` stays high while a switch is due or the six fresh beats are running, so STANDBY does not cut a switch.

Power and events
----------------

A flit starts only while ``pwr_rtx_tx_on`` and ``trn_link_up`` are high. ``rtx_pwr_tx_busy`` is high while there is anything to send: a payload offered by cd_pck, a flit in the pipeline, a replay, or an owed NAK, ACK, answer or credit update. ``rtx_pwr_idle`` is high when the unit is not busy and the replay buffer is empty.

``rtx_reg_evt`` carries one-cycle pulses.

===  ===================  ==========================================================
Bit  Event                When
===  ===================  ==========================================================
0    data flit sent       a data flit has gone whole onto the lanes, replays included
1    data flit accepted   in-order data flit judged good
2    CRC error            framed flit with a failing CRC field, shadow flits included
3    NAK sent             a NAK control flit has gone whole onto the lanes
4    NAK received         NAK control flit judged good
5    replay started       the first flit of a replay has gone whole onto the lanes
6    replay timeout       replay timer expired
===  ===================  ==========================================================

The partner frames and counts only whole flits, so we count a flit sent only once the last word of its last beat has left cd_lan. cd_lan sends the last word of a beat in the cycle in which it takes the next beat, so with FEC off a flit is on the lanes at the first ``lan_rtx_ready`` after its last beat left S3. With FEC on, cd_fec holds every beat for one more slot, and it takes the second ``lan_rtx_ready``. Two flags behind S3 (``tx_end_l1`` and ``tx_end_l2``) carry the last beat of a flit with its kind through these slots. They are cleared while ``trn_link_up`` or ``pwr_rtx_tx_on`` is low and on ``trn_link_init``, because cd_lan drops a beat it has not finished in each case. A flit that a retrain cuts is therefore never counted, and its replay is counted when it goes out whole. For example, at x4 with FEC off, a data flit whose beat 3 leaves S3 in cycle 0 is counted when cd_lan takes the next beat in cycle 4, and bit 0 pulses in cycle 5. If the link goes down in cycles 1 to 4, it is not counted.

The replay event follows the first flit of a replay in the same way, so a replay whose first flit is cut counts once, with the replay that the retrain starts. The width policy load (bit 0 and ``rtx_pwr_lm_replay``) moves with it. The replay timeout is a timer event and is counted when the timer expires.

FEC on
------

With ``trn_fec_on`` high the link carries the Reed-Solomon code of the FEC option, and cd_fec sits between us and cd_lan. The mode changes only while the link is down, so we treat it as static.

On transmit we build every flit, new, replayed or control, with slot 14 zero. S1 replaces bytes 44 to 59 of beat 3 with zeros before the CRC engine sees them, so both CRC fields cover zero parity bytes whatever the payload held there, and cd_fec writes the parity over them after us. ``rtx_fec_sof`` marks beat 0 of every flit at the output (``tx_valid_s3`` with ``tx_first_s3``). Our ready input is cd_lan's ready passed through cd_fec, so the pipeline and its events behave exactly as with FEC off, and cd_fec adds its own register behind S3.

On receive a 2:1 multiplexer in front of the framer takes the beats from cd_fec instead of cd_lan. cd_fec has already framed them, so a window starts here only at a beat that cd_fec marks as beat 0 of a window (``fec_rtx_flit`` with ``fec_rtx_beat`` zero), even when its type byte reads zero. Bytes 44 to 59 of beat 3 are zeroed in the multiplexer, so the CRC check and the payload for cd_upk both see zero parity bytes. Everything behind the multiplexer is the FEC-off receiver, which stays in step with cd_fec because both take four beats per window. cd_fec gives its verdict (``fec_rtx_end``) in the cycle after beat 3 leaves it, which is our verdict cycle for that window.

============================  =====================================================================
cd_fec verdict                Action at our verdict
============================  =====================================================================
clean or corrected            CRC check and sequence rules as with FEC off
``fec_rtx_drop``              no verdict at all: no count, no NAK, no ACK, no change of the error run
``fec_rtx_uncorr``            CRC error: counted, NAK owed, discard
============================  =====================================================================

A window with a non-zero syndrome is dropped on cd_fec's fast path and comes again corrected from its correction path, so the drop must leave no trace here. A window whose type byte is zero after correction is dropped too.

We also feed the FEC counters of cd_reg (``rtx_reg_fec_end``, ``rtx_reg_fec_uncorr`` and ``rtx_reg_fec_corrected``). A verdict is passed on when the framer took beat 3 of its window in the cycle before and the link is still up, and the outputs are registered, so they pulse in the same cycle as the CRC error event of the same window. A window that the stop after our own error run, a cut or a link drop keeps from the framer is therefore left out of ``CD_FEC_CORR`` and ``CD_FEC_UNCORR`` exactly as it is left out of ``CD_CRC_ERRS``. A window dropped because its type byte is zero after correction is framed, so its corrected symbols count. ``rtx_reg_fec_corrected`` holds its value between pulses.

A window that is still open when the receiver leaves data mode is dropped without a count or a NAK, in both modes. With FEC off we see it as ``lan_rtx_data_mode`` low while the framer is inside a window, and with FEC on as a cd_fec drop while the framer is inside a window (cd_fec cuts the window in the same way and sends its drop in the next cycle). The framer then returns to hunting, or to discarding if the window was a shadow flit.

With FEC off the multiplexer and the drop gates are the only additions on the receive path, and no cycle is added on either path.

The idle runs that the far receiver relies on still cover the longer receive path. cd_fec's correction path keeps at least four beats of every idle run, so the six idle beats in front of a replay still end a discard and rearm the NAK. At a width change the far cd_trn switches the receive gearbox about four cycles after the LM flit's last beat leaves cd_lan with FEC off. With FEC on that becomes five cycles on the fast path and at most 13 on the correction path, against 15 idle beats at the old width (cd_fec's register carries the 16th across the switch) and the cycle the gearbox loses at the switch, so the SYNC still arrives at the new width at x16. At x8 and x4 each idle beat takes two or four cycles, and the margin is larger.

Rules at the unit boundary
--------------------------

These points are not fixed by the interface specification, and the unit relies on them.

* Once cd_pck has handed over beat 0 of a payload it keeps ``pck_rtx_valid`` high until beat 3 has been taken, and it offers beats in order 0 to 3. ``rtx_pck_ready`` does not depend on ``pck_rtx_valid``. A pause inside a payload is flagged by the checker, and the unit survives it by sending the flit as idle beats and replaying it.
* After ``trn_link_init`` cd_pck starts again at beat 0.
* cd_lan sends the last word of a beat in the cycle in which it takes the next one, and with FEC on cd_fec adds exactly one slot in front of it. The sent events rely on this.
* ``lan_rtx_valid`` is high for every received beat, idle beats included, and may be low between beats at x8 and x4. It is never high while ``lan_rtx_data_mode`` is low.
* With FEC on, ``fec_rtx_valid`` may be low between the beats of a window on the correction path, and a window's beats come with ``fec_rtx_flit`` high and ``fec_rtx_beat`` counting 0 to 3.

Verification
------------

The unit testbench (``dv/unit/cd_rtx``) has thirteen cases. Every figure and seed result below comes from ``make test TEST=cd_rtx.<case> SEED=<seed> COVERAGE=0``.

``crc`` drives ``cd_rtx_crc`` alone with random flits (random, all zero, all one, single bit and half-zero patterns), random stalls, bubbles and resets, and compares every CRC field with zlib's ``crc32`` through DPI-C, the second one started from the first.

``loop_clean`` joins two ``cd_rtx`` through a channel model with a fixed delay of 12 beats, the ``lan_rtx_ready`` rhythm of x16, x8 or x4 chosen at random at every link initialisation, a power model that enters STANDBY after 30 idle cycles and wakes in eight, and a source that changes its load between full, half, light and none. It checks that every payload arrives exactly once and in order, that every wire flit carries CRC fields equal to zlib's and the right payload for its sequence number, that control flits carry no sequence number or slots, that every reported header was sent, that a replay buffer entry is never freed before the far side has delivered it, and that a clean channel causes no NAK, CRC error or replay. It also measures the use of the wire with a full source at x16 and the latency through the unit. Link initialisation and a reset of both units happen in mid-traffic.

``loop_fer`` runs both sides at x16 with full sources and corrupts every flit with a probability of ``+FER_PPM`` per million (1,000 by default). It measures goodput as the payload beats delivered over the beats offered by cd_lan and fails below 90 percent of the error-free figure of ``loop_clean``.

``loop_errors`` adds corruption and loss: data flits are corrupted (3 percent) or dropped (2 percent), control flits corrupted (5 percent), NAKs corrupted (30 percent) or dropped (10 percent), half of the data flits with sequence number 0 after a wrap are corrupted, idle beats are sometimes turned into false flit starts, and half way through a storm corrupts every flit for 4,000 cycles so that the retrain path is taken. Retrains requested by the unit are carried out by dropping ``trn_link_up`` on both sides and changing the width. The run fails if any of these cases was never injected. It also checks that at least six idle beats go in front of every data flit that neither follows the previous one nor goes out for the first time, which covers a replay that an ACK moves forward. A run at seed 2 takes about 90 NAKs from control flits that arrive while the receiver is discarding.

``loop_width`` runs both sides with a cd_trn model that asks for a random new width every 300 to 3,000 cycles and marks the next source flit as the LM, and with a channel that follows ``rtx_lan_width`` for its lane rhythm. The far receiver of each direction switches three cycles after it delivers the LM flit of the current training. Until then beats tagged with another width reach it as random garbage, and after its own switch it receives nothing until the first beat at its new width (the SYNC). The LM flit is corrupted (30 percent) or dropped (20 percent), control flits of the other direction are corrupted or dropped (15 percent each) while a change is open, and other flits are corrupted at one percent. On top of the delivery checks it checks that every data flit on the wire carries the width that its sequence number calls for, and it fails unless at least four changes completed and an LM flit was hit. A reset of both units in mid-traffic and link initialisations with new trained widths are included. Seeds 1 to 8 pass with about 60 changes each, and a copy of the design that always replays at the new width fails the width check at once.

``loop_width_lanes`` is ``loop_width`` with shorter waits between changes (50 to 400 cycles), and in both the bench fails if any beat goes out wider than a change that ``rtx_trn_wlm_done`` already reported. The old transmitter, which reported a change on the ACK of the LM alone, fails it in seeds 1 to 8.

``loop_events`` is ``loop_errors`` with two more checks. A CRC error after an accepted flit must be answered with a NAK within 1,000 cycles unless the link goes down first or a NAK for a gap has gone out since the accept (one NAK per error run), and the run fails if the channel corrupted flits but no CRC error event (``rtx_reg_evt`` bit 2) was seen.

``loop_cut`` is ``loop_errors`` with the link dropped for 30 to 120 cycles at random moments, about once every 800 cycles, so that retrains cut flits on their way to the lanes. A lane model in the channel follows the last beat of every flit for the ``R`` cycles its words take after the lanes took it, and counts the flit as sent whole only if the link stayed up and the transmitter on throughout. The data flit and NAK sent events of each side must equal these counts, the run fails unless some flit was cut, and the replay events must not exceed their causes (NAKs received, timeouts, link drops and link initialisations).

``loop_nak_rearm`` runs both sides at x16 with full sources on an otherwise clean channel and damages one data flit at a time in its last beat, whose type byte is made non-zero if it was zero. In every other episode the link drops in the cycle the CRC error is reported, and the second beat after the link comes back is turned into a false flit start. A receiver armed by an accepted flit or by a retrain must answer its next CRC error with a NAK within 19 cycles (a flit in progress, the transmit latency, the power model's wake and a margin of four).

``loop_ack_loss`` drops every flit of one side for a while as the partner keeps sending. The replay must start at the oldest unacknowledged flit, no sooner than TIMEOUT cycles after the last ACK progress and no later than TIMEOUT plus 21 cycles after the later of that progress and the first lost flit. The unit replayed 307 to 316 cycles after the last progress at TIMEOUT 300 in seeds 1 to 12.

``rx_nak_once`` drives ``cd_rtx_rx`` alone with six directed beat sequences, each a few flits with gaps, CRC errors, control flits and idle beats between them, and counts the NAKs requested against the one per error run that the specification allows. Three of the sequences put a gap flit one idle beat behind a sparse flit or a control flit.

``rx_fec`` drives ``cd_rtx_rx`` alone as cd_fec would, with windows, beat marks and verdicts, and then with FEC off through the cd_lan inputs. Its flits carry CRC fields computed by zlib over zero parity bytes and random non-zero bytes in the parity, and it checks the accepted, CRC error and NAK counts after each step and every delivered payload against the flit's slots with slot 14 zero. The steps are a clean window, a fast-path drop followed by the resent window, an uncorrectable window with a good CRC followed by its replay, a window of idle beats that cd_fec drops, a window cut after two beats followed at once by the next one, and with FEC off a flit cut by the end of data mode and sent again. Copies of the design without the parity zeroing, without the drop, without the uncorrectable verdict or without the data-mode drop each fail it.

``rx_fec_count`` drives ``cd_rtx_rx`` alone with cd_fec windows at the beat rhythms of x16, x8 and x4, and a model of the counting rule runs on the same stimulus. Each rhythm sends corrected windows and a dropped idle window, a run of eight uncorrectable windows with corrected windows back to back behind it, windows that end while the link is down, and verdicts in the last cycle before a link drop and in the first cycle after it. The sums of the FEC outputs, taken as cd_reg takes them, and the CRC error count must equal the model after each step. In seed 1 the outputs add 72 corrected symbols and 27 uncorrectable windows, where counting every verdict would give 144 and 33.

In the loop cases the credit model keeps its own account of the rows granted since the last header. It raises ``crd_rtx_owed`` when a class is owed a largest message, as cd_crd does, and otherwise at random, and drops it after ``rtx_crd_hdr_sent``. An update owed for 400 cycles with the link up is an error.

In every loop case but ``loop_fer`` the source model raises ``pck_rtx_pending`` for 1 to 48 cycles before some of its flits at half and light load, as cd_pck does while a message fills its flit. The testbench keeps its own account of NAK answers owed, and it fails when a control flit starts while a message is under way, the replay buffer has room, no NAK answer is owed, and fewer than 30 cycles have passed since the last header. It also fails unless a control flit, and one for a large credit update, was held back at least once. A copy of the design without the hold fails ``loop_clean`` seed 1 with control flits started behind a message, and so do a copy that sends a large update at once and one that answers a starved flag at once (cycle 1070). The source model raises random starved flags, and the testbench fails when one waits more than 56 cycles for a header, counting only the cycles in which the transmitter could start a flit (link up, lanes on, no replay, NAK or width switch due), and unless at least one was answered by a data flit.

Results of the seeds in the test list, from ``make test TEST=cd_rtx.<case> SEED=<seed> COVERAGE=0``:

=================================================  ======================================
Measurement                                        Result
=================================================  ======================================
CRC fields checked against zlib (``crc``, seed 1)  8,009
x16 wire use with a full source (``loop_clean``)   99.6 and 99.8 percent (sides A and B)
cd_pck beat to cd_lan at x16                       3 cycles
Wire beat 0 to cd_upk beat 0                       5 cycles
Control flits checked, cycles held (seed 1)        9,095 and 198 (100 with a large update)
Goodput at a flit error rate of 1e-3 (seed 4)      98.0 and 99.1 percent
Replays in ``loop_errors`` (seed 2)                221 and 271, with 6 retrain requests
Flits cut at the lanes in ``loop_cut`` (seed 1)    26 and 24, with 121 link drops
=================================================  ======================================
