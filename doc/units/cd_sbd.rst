cd_sbd: sideband
================

cd_sbd carries short messages between the two dies on a pair of slow wires in each direction, a clock and a data wire, clocked from ``aclk``. Its clients are cd_trn (training and link-down notices), cd_pwr (power negotiation and wake) and cd_reg (remote register access). Each message is 54 bits, a 6-bit opcode and a 48-bit payload, and travels as one 64-bit frame with a sequence bit and a CRC-8. A frame is acknowledged by the partner and sent again until it is, so every message is delivered exactly once and in order while both ends stay out of reset. Training frames whose training step has ended are the exception, because they are dropped.

The unit has four parts: the serializer (``cd_sbd_tx``), the receiver (``cd_sbd_rx``), the CRC-8 network (``cd_sbd_crc``, used once for sending and once for checking) and the link logic in ``cd_sbd`` itself, which holds the outstanding frame, the sequence bits, the ACK to send, the routing and the crossings.

Wires and frames
----------------

The serializer sends a frame most significant bit first. Every bit takes four ``aclk`` cycles, two with the clock wire low and two with it high, and the data wire changes only in the cycle in which the clock falls. Both wires come straight from flops. After a frame, and after reset, both wires stay low for 128 ``aclk`` cycles (32 bit times) before the next frame starts, so a frame plus its quiet time occupies the wire for 384 cycles.

The receiver passes both wires through one two-flop ``cd_sync`` and shifts in the data bit at every rising edge of the synchronised clock. The 64th bit completes a frame. If the clock stays low for more than 32 cycles inside a frame, the partial frame is dropped. This happens after a wire error that swallows a clock pulse and when the partner is reset in mid-frame, and the frame is then recovered by the sender's retry.

A frame is checked by recomputing the CRC over bits 63:8. A frame with a bad CRC is dropped without an answer.

Sequencing and retry
--------------------

One frame is outstanding at a time. It is sent, and sent again 1,536 ``aclk`` cycles after each transmission until the matching ACK arrives. The timeout covers the partner finishing a frame already in progress, its quiet time and the ACK frame itself, about 1,000 cycles in the worst case.

ACK frames are not acknowledged and go ahead of the outstanding frame. An ACK carries the sequence bit of the frame it answers and, in payload bits 5:0, that frame's opcode. The sender takes an ACK only when both match its outstanding frame, so an ACK left over from before a reset can never complete a RESET frame.

The receiver keeps the sequence bit it expects next.

==========================================  ==========================================================
Frame received with a good CRC              Action
==========================================  ==========================================================
ACK matching the outstanding frame          frame done, own sequence bit flips (not for RESET)
RESET                                       ACK it, expected bit and own sequence bit return to 0,
                                            an outstanding frame is sent again (a REG_RESP or a
                                            training frame is dropped), cd_trn gets LINK_DOWN
other opcode, sideband not up               ignored, no ACK
expected sequence bit, client queue free    delivered, ACK, expected bit flips
expected sequence bit, client queue full    ignored, no ACK, so the partner retries
other sequence bit (a repeat)               ACK only
==========================================  ==========================================================

A message whose opcode belongs to no client (zero, or anything above REG_RESP) is acknowledged and dropped.

Reset and link-down notices
---------------------------

After ``arst_n`` the outstanding frame is RESET with sequence bit 0, and no client message is taken until its ACK arrives. ``sbd_up`` then rises and stays high until the next ``arst_n``. The partner takes RESET as a restart of both its sequence bits. Its own outstanding frame is sent again under the new numbering, so a message that was in flight when we were reset is delivered once more to the fresh receiver rather than lost. The exception is the partner's answer to one of our register requests, which it drops, because we no longer wait for it. Until our RESET is acknowledged we ignore every frame but RESET and ACK, because a frame numbered before the partner saw our RESET could otherwise be taken as a repeat.

When ``lnk_in_reset`` rises (the link domain of this die went into reset, for example through ``lrst_n``), a LINK_DOWN frame is queued ahead of every client message. A LINK_DOWN that cd_trn hands over (on DISABLE) joins the same notice rather than the training frames. A received RESET or LINK_DOWN reaches cd_trn as the message ``{CD_SB_LINK_DOWN, 48'h0}``, so cd_trn sees link loss in the same way for both.

Stale training frames
---------------------

A training frame (TRAIN_REQ or LANE_RESULT) is only meaningful within the training step that formed it. Once that step has ended, the partner could take an old TRAIN_REQ as a new request, or an old request with the link-layer-reset flag could restart an ACTIVE partner. We therefore drop every training frame we still hold when its step ends. A step ends in four ways:

* cd_trn hands over TRAIN_DONE. cd_trn does so at every restart and end of a training and at every link loss, and its own LINK_DOWN counts as one. TRAIN_DONE is never sent.
* We deliver a link-down notice (a received LINK_DOWN or RESET) to cd_trn. cd_trn formed everything it handed over before it saw the notice, so every training frame is dropped until cd_trn answers with a TRAIN_DONE or LINK_DOWN whose payload bit 0 is set. ``sbd_trn_loss_q`` counts the notices not yet answered.
* ``lnk_in_reset`` rises, and the queues of the crossing are reset with the link domain.
* The partner's RESET arrives, which also delivers a notice.

The step end must be seen while the frames in front of it still wait, so cd_sbd moves cd_trn messages out of ``u_trn_in_fifo`` as soon as they arrive, into ``u_trn_fifo`` of four entries on ``aclk``. TRAIN_DONE and LINK_DOWN never enter it. At a step end ``sbd_trn_stale_q`` takes the number of entries, and those entries are popped without being sent, as ``sbd_reg_stale_q`` does for register requests. cd_trn hands over at most one TRAIN_REQ and one LANE_RESULT per step, so the queue never fills in front of a step end.

The outstanding frame needs more care because of the sequence bit. If a training frame was never transmitted, it is simply dropped, and the next frame takes its bit. If it was transmitted, the partner may or may not have taken it, and we cannot tell which. Were the frame dropped and the bit reused, a partner that had taken it would ACK our next frame as a repeat and lose it. Were the bit flipped, a partner that had not taken it would do the same. So the frame stays outstanding with its bit, and only its content changes, to a frame with opcode zero, which belongs to no client. A partner that took the old frame ACKs the new one as a repeat, and one that did not takes it as new, and either way nothing reaches its cd_trn. An ACK of the old frame still in flight ends a frame of opcode zero as well, because it proves the partner took the old one. Without that, the end of almost every training would hold the next power or register frame behind one more exchange, because the last LANE_RESULT is usually still unacknowledged when the link reaches ACTIVE. After the partner's RESET both sequence bits restart, and the training frame is dropped without a replacement.

This holds at our own link reset too, and the pending LINK_DOWN follows the zero frame as our next new frame, so the partner takes exactly one LINK_DOWN for the reset. We do not turn the old frame into LINK_DOWN itself, although that would reach the partner one exchange sooner. A partner that had taken the old frame would ACK such a LINK_DOWN as a repeat without delivering it, so a second LINK_DOWN would still be needed, and a partner that had not taken it would then see two link losses for one reset. The zero frame costs one frame exchange before the LINK_DOWN at most, and nothing when an ACK of the old frame is already on its way.

The partner also holds frames from before our link reset. After ``lnk_in_reset`` rises we acknowledge and drop frames for cd_trn (``sbd_down_wait``) until the ACK of our last LINK_DOWN arrives. The partner formed every frame it sends before that ACK without knowing of our reset, and the frames that follow the ACK on the wire come from its next step, because the partner drops its own training frames when it delivers our LINK_DOWN.

For example, B's link domain is reset while its TRAIN_REQ waits behind the ACK it owes A, and A has a second TRAIN_REQ queued. At the reset B's TRAIN_REQ is dropped (or, if it was on the wire, becomes a zero frame), and LINK_DOWN is B's next new frame. A's second TRAIN_REQ reaches B before A has the LINK_DOWN and is acknowledged and dropped. When A delivers the LINK_DOWN, it drops what is left of its training frames, and both dies stay in DOWN until TRAIN is written.

Link domain held for OFF
------------------------

While cd_pwr holds the link domain in reset for OFF (``pwr_lnk_hold``) we send no LINK_DOWN, because both link layers restart at the exit anyway. A training frame other than LINK_DOWN is then neither taken nor acknowledged (``sbd_rx_off_wait``). The partner reads our ACK of its TRAIN_REQ as the request taken by our link domain and stops keeping a written TRAIN, so an ACK here would claim a request that no link domain has seen. Without the ACK the partner sends the frame again every 1,536 cycles, and the first retry after the release reaches cd_trn. ``sbd_lnk_off_q`` keeps the rule from the hold until ``lnk_in_reset`` has fallen, because the link domain leaves reset a few cycles after the hold ends. A LINK_DOWN is still acknowledged and dropped, and a zero frame that replaces the partner's training frame at the end of its step is acknowledged as usual, so the partner's sideband is held for one training step at most.

At a normal OFF exit the rule does not act. The initiator can send its TRAIN_REQ only after the partner's ACK of its WAKE, which takes a frame time (about 384 cycles) to arrive, and the partner starts to release its link domain as it takes the WAKE (16 cycles of power-up in cd_pwr and a few of synchronizers), so the request finds the partner's link domain running and the exit takes as long as before. The rule acts when a release takes longer than a frame, for example when the partner's ``lclk`` is not running when the WAKE arrives, or when a die trains after its own auxiliary reset while the partner is still in OFF. The request then reaches cd_trn with the first retry after the release, in the unit case ``off_hold`` at most 1,540 cycles after ``lnk_in_reset`` fell. Meanwhile the partner's power and register frames wait behind the unanswered training frame.

SLEEP does not reset the link domain. Frames for a sleeping cd_trn wait in the crossing and are acknowledged only when it has room, so an ACK in SLEEP still means that cd_trn will see the frame.

Clients and crossings
---------------------

=============  =========================  ======================================================
Client         Opcodes delivered to it    Path
=============  =========================  ======================================================
cd_trn         TRAIN_REQ to LINK_DOWN     ``cd_async_fifo`` of four entries each way, on lclk,
                                          then ``u_trn_fifo`` of four entries towards the wire
cd_pwr         PWR_REQ to WAKE            two-entry ``cd_fifo`` towards the client, on aclk
cd_reg         REG_RD to REG_RESP         two-entry ``cd_fifo`` towards the client, on aclk
=============  =========================  ======================================================

Client messages are taken for sending in this order: a pending LINK_DOWN, then cd_trn, cd_pwr and cd_reg. The sideband is slow (about one message per 800 ``aclk`` cycles in each direction once ACKs are counted), so the order only matters under load.

The aclk side of both cd_trn FIFOs and ``u_trn_fifo`` are held in reset while ``lnk_in_reset`` is high, and the lclk side is reset by ``lrst_n``. While the link domain is in reset, messages from cd_trn are therefore ignored, and frames for cd_trn are acknowledged and dropped. A LINK_DOWN notice that finds the FIFO full waits in a flag, and a frame for cd_trn is not taken until the notice is delivered.

Each FIFO also resets one side with the other. ``lrst_n`` falls between ``aclk`` edges, and if it reached the aclk side of a FIFO directly, the read port of ``u_trn_in_fifo`` and the ready of ``u_trn_out_fifo`` could change just before an ``aclk`` edge. The outstanding frame register (``sbd_out_op``, ``sbd_out_pay``) could then load a mixed opcode and payload that still gets a good CRC-8, and the sequence bits could take a frame that was never acknowledged. Both FIFOs are therefore built with ``CROSS_RESET_CLOCKED``. The far side's reset is first caught by a ``cd_rst_sync``, so a short pulse is not lost, and then passes a ``cd_sync`` on our own clock, so it takes effect at one of our clock edges, two or three cycles after it was asserted. That is no later than the far side's cleared Gray pointer can reach our flags, and ``lnk_in_reset`` closes the aclk side at about the same edge. In the meantime a port may still take a transfer, which the reset then drops. Each side must stay in reset for at least three cycles of the other side's clock, so that the other side has taken the reset before this one leaves it. A link reset must therefore last at least three ``aclk`` cycles (``lnk_in_reset`` needs about as long to see it). ``arst_n`` resets both sides at once, asynchronously, as before.

``sbd_pwr_busy`` is high while the outstanding frame came from cd_pwr and its ACK has not yet arrived. cd_pwr uses it to learn that the partner has received its PWR_ACCEPT. ``sbd_pwr_lost`` pulses for one cycle when a RESET frame (bit 1) or a new LINK_DOWN frame (bit 0) arrives, so that cd_pwr can leave SLEEP on link loss while the link domain, and with it cd_trn, has no clock.

``sbd_pwr_req_start`` pulses in the cycle the serializer takes a PWR_REQ frame, first transmission or retry, and the frame's first bit is on the wire in the next cycle. cd_pwr starts its answer time from the first pulse.

``sbd_reg_err`` pulses for one cycle on a CRC error, a dropped partial frame and every retry.

``sbd_reg_lost`` pulses for one cycle, one cycle after a RESET frame arrives, unless a REG_RD or REG_WR of cd_reg is the outstanding frame or is taken in that cycle. Such a request is sent again after the RESET. Any other register request has either not been handed over yet or has been acknowledged by the partner, which has now lost it, and cd_reg ends that access with ERR.

``sbd_reg_flush`` is high in the cycle a RESET frame arrives, and voids the register traffic from before the partner's reset in both directions. An outstanding REG_RESP is dropped rather than sent again, and so is one taken from cd_reg in that same cycle, since cd_reg drops what it still holds on the same edge. The REG_RD and REG_WR frames still queued towards cd_reg are dropped unseen. We count the queue entries at the RESET in ``sbd_reg_stale_q``, and while that count is non-zero a request at the head is popped without ``sbd_reg_valid``. A REG_RESP in the queue answers our own access and is still delivered. At the top level the queue hardly ever holds a request at that point, because the partner sends one request at a time and cd_reg takes it as soon as its slot is free, but the unit does not rely on that.

Verification
------------

The unit testbench (``dv/unit/cd_sbd``) connects two cd_sbd back to back with random traffic from all three clients in both directions and random backpressure at every sink. Wire errors flip one data bit or swallow one clock pulse, about once every 3,000 ``aclk`` cycles on each wire. Four resets, of either die and either of both domains or the link domain alone, fall in the middle of traffic, each at a random point between two ``aclk`` edges. Every message carries a stream number and a serial, and the testbench checks that each stream is delivered in order with no repeat or gap. Within 30,000 cycles of a reset a gap or one repeat of the last message is allowed, because a reset loses what the reset die held. It also checks that every partner reset produces a LINK_DOWN at cd_trn, that ``sbd_up`` rises after every auxiliary reset and that all messages arrive by the end. It decodes every frame on the transmit wires and requires ``sbd_pwr_req_start`` to pulse exactly three ``aclk`` cycles before the first clock edge of each PWR_REQ frame, retries included, and at no other time. Seed 1 sees 35 and 34 PWR_REQ frames on the two sides (``make test TEST=cd_sbd.random SEED=1``). Every decoded frame is also divided by x^8 + x^2 + x + 1 and must leave no remainder. Both ends of the bench share ``cd_sbd_crc``, so without this check a wrong polynomial would pass. All of this is the case ``random``. The case ``clean`` runs the same traffic with neither wire errors nor resets. The case ``aux_resets`` runs it with twelve auxiliary resets of a random die, 10,000 to 30,000 cycles apart, so that RESET frames often find a register request outstanding and the rule for ``sbd_reg_lost`` is exercised both ways (seed 1 gives 7 and 6 pulses on the two sides).

Every case also checks that a reset voids register traffic. A REG_RESP that a die took from its client before the partner's RESET arrived must never be delivered to the partner, and a REG_RD or REG_WR that a die took before its own reset must not reach the partner's client after the partner has received that die's RESET. The case ``stale_reg`` makes both happen without random traffic. Die B hands over a REG_RESP and die A is reset 5 to 150 cycles later, before the frame can be acknowledged, and B's next REG_RESP must still arrive. Then B's register sink is held while A sends a REG_RESP and a REG_WR (and in a second round a REG_RD and a REG_RESP), A is reset with both in B's queue, and only the REG_RESP may reach B's client. B's client is ready only while a message is offered in this case, so a stale request must be popped by cd_sbd itself. Last, B's client takes a REG_WR from the queue in exactly the cycle that A's RESET arrives, and A's next REG_WR must still be delivered. It would be dropped if the request taken at the RESET were counted as stale. On the RTL before this rule B sent the old REG_RESP again and delivered both requests (seeds 1 and 2).

The case ``stale_trn`` checks the rule for stale training frames. Only cd_trn traffic runs, with wire errors, and the cd_trn sinks take a message only about once in 70 ``lclk`` cycles, so that frames queue on both sides. Up to 60 times, 800 to 6,000 cycles apart, either source hands over a TRAIN_DONE, or the link domain of either die is reset. As cd_trn does, each source hands over at most two messages per step and answers every LINK_DOWN it is given with TRAIN_DONE (bit 0 set). The testbench watches the messages entering each die's queue towards cd_trn and requires that no message of the partner arrives more than 400 cycles (one frame with its quiet time) after the step end that followed it, and that after a reset of a die's link domain no message arrives that the partner handed over before its answer to that reset. It also decodes the wires and requires LINK_DOWN to be the first frame other than ACK or a zero frame that a die starts after its link reset, and at least one frame of opcode zero in each run. The other cases check the first two rules at their resets, where the step end is the reset or the answer to it. On the RTL before this rule, seed 1 reports 26 stale deliveries.

The case ``link_down_once`` checks that a link reset reaches the partner as one LINK_DOWN. Four times, die A's cd_trn sink is held while B hands over five TRAIN_REQs, so A's crossing fills and the fifth is sent without being taken. Once B retries it, B's link domain is reset, and after A's sink is released A must deliver exactly one LINK_DOWN. On the RTL that turned the sent frame into LINK_DOWN, A delivered two in every round (seeds 1 and 2).

The case ``off_hold`` checks the rule for a link domain held for OFF. Eight times, one die's hold is raised, the other die's cd_trn hands over a TRAIN_REQ, and the hold is released 500 to 4,000 cycles later, or in half the rounds within eight cycles of the end of the request's second transmission, so that it arrives while the reset is still leaving the link domain. The ACK notice must name a request that entered the held die's cd_trn queue, the request must arrive after the release, and no LINK_DOWN may reach the partner. On the RTL that acknowledged these frames, the notice came for a request the held die had dropped and the request never arrived (seeds 1 and 2).

The checker of ``cd_async_fifo`` requires, for FIFOs built with ``CROSS_RESET_CLOCKED``, that ``in_ready`` and the read port (``out_valid``, and ``out_data`` while valid) change only at an edge of their own clock or with their own side's reset. With the cross resets asynchronous, the ``random`` case fails this on seed 1 when ``in_ready`` of ``u_trn_out_fifo`` drops between two ``aclk`` edges.

The bound checker ``cd_sbd_chk.sv`` keeps a reference of the frame sequence (our RESET acknowledged, the outstanding frame and its sequence bit, the bit of the next new frame) and asserts that RESET goes first with bit 0, that every later data frame is the outstanding one with the reference bit, and that a retry repeats the bit of the transmission before it unless the partner's RESET came in between. Its reference follows the drop and the replacement of the outstanding training frame, and it asserts that a training opcode is transmitted only while the frame taken from cd_trn has not been dropped, and that no training frame other than LINK_DOWN is taken from the time ``pwr_lnk_hold`` rises until ``lnk_in_reset`` has fallen after it. ``dv/formal/cd_sbd.sby`` proves the same properties (doc/formal.rst), assuming that only cd_trn hands over training opcodes. The checker also requires ``sbd_reg_lost`` to follow every RESET frame, and only those, that arrives while its own reference holds no register request, and covers a RESET that finds one held. Its reference drops an outstanding REG_RESP at the partner's RESET, so a REG_RESP sent after that would fail the frame check, and it covers both kinds of drop.
