cd_trn training unit
====================

cd_trn runs the link state machine and drives the lane modes and maps of cd_lan. A training is two sideband exchanges (TRAIN_REQ and LANE_RESULT) around three steps that run on the lanes alone (ALIGN, lane test, MARKER and SYNC). Every lane step moves on only once the local receiver has seen the partner in that step, so the dies stay in step however late the sideband delivers. With the test sideband at about 2,000 cycles per message and a 300-cycle PLL lock, training reaches ACTIVE about 8,800 ``lclk`` cycles after TRAIN.

States
------

=========  =============  ============  ================================================================================
State      Lane mode      LSTATE        Leaves when
=========  =============  ============  ================================================================================
DOWN       QUIET          DOWN          TRAIN is written, or a TRAIN_REQ arrives with AUTO_TRAIN set
PLL        QUIET          WAIT_PLL      ``pwr_trn_lanes_up``; TRAIN_REQ is then queued
REQ        QUIET          TRAIN         the partner's TRAIN_REQ has arrived (to PLL first if its epoch is newer)
ALIGN      ALIGN          TRAIN         64 cycles after the first receive lane locks (to MARKER on a wake)
LTEST      LTEST          TRAIN         ``lan_trn_ltest_done``; LANE_RESULT is then queued
RESULT     LTEST          TRAIN         the partner's LANE_RESULT has arrived
MAP        LTEST          TRAIN         18 cycles, one lane per cycle
WIDTH      LTEST          TRAIN         one cycle; fewer than four usable lanes either way restarts training
MARKER     MARKER         TRAIN         128 cycles after ``lan_trn_deskew_ok``
SYNC       DATA           TRAIN         ``lan_trn_sync_ok``
ACTIVE     DATA           ACTIVE        retrain, link loss, a newer TRAIN_REQ or ``pwr_trn_sleep``
SLEEP      QUIET          SLEEP         ``pwr_trn_sleep`` falls (the wake goes to PLL with the saved maps), or link loss
=========  =============  ============  ================================================================================

LSTATE reads RETRAIN instead of WAIT_PLL or TRAIN during a retrain, and ``trn_link_up`` is high in ACTIVE only.

Lane power
----------

``trn_pwr_lane_en`` has one bit per physical transmit lane, and cd_pwr asks P0 for the lanes it holds and P1 (electrical idle) for the others. cd_pwr also takes every lane to P1 in STANDBY and to P2 or P3 in SLEEP and OFF, whatever this port says.

=======================  ======================================================================
State                    Lanes asked for
=======================  ======================================================================
DOWN                     none
PLL to SYNC              all 18
ACTIVE                   the lanes that carry a logical lane below the width (see Width change)
SLEEP                    the lanes of the saved map under the trained width
=======================  ======================================================================

Training needs every lane. ALIGN and the lane test run on all 18, and a wake checks in ALIGN that every receive lane that passed the last lane test has locked again, so the partner must drive its unused lanes too. Once ACTIVE, lanes above the width and a repair lane that the map does not use go to P1. The lanes are named in our transmit numbering, so reversal does not change them. For example, at x8 with lane 3 dead and no spare in use, lanes 0 to 2 and 4 to 8 stay in P0 and the other ten go to P1.

When a retrain or a wake adds lanes, ``pwr_trn_lanes_up`` still reports the old lanes for two cycles, because cd_pwr registers it twice. PLL therefore moves on only after ``LANE_SETTLE`` (4) cycles without a new lane in the request.

Why the lane steps stay in step
-------------------------------

A die switches its transmitter from ALIGN to LTEST only after its own receiver has locked, that is after the partner has started ALIGN. The 64 cycles of extra ALIGN are far more than the partner's receiver needs to lock (eight words plus four of skew) once it is looking. The partner sends LANE_RESULT only after its lane test window closed, so by the time a die has the partner's LANE_RESULT it can stop sending LTEST.

The same holds for MARKER. A die deskews only on the partner's MARKER words, so the partner is already in MARKER mode, and the 128 further MARKER cycles let the partner's receiver deskew too (it needs about 30) before SYNC arrives. Both receivers look for SYNC from the moment they are deskewed, so the SYNC of the die that finishes first is never missed. A die reports ACTIVE when it has sent SYNC and its receiver has seen the partner's, and at that point the partner's receive path is already in DATA mode.

Lane maps and width
-------------------

The maps are built in MAP from three inputs: the partner's LANE_RESULT (good lanes in our transmit numbering), our own result (good receive lanes and the far lane each one carries) and the negotiated limits.

* The transmit map takes our good transmit lanes in increasing physical order. Lanes 16 and 17 are candidates only when both dies set SPARE_EN.
* The partner's transmit map is built the same way from our own result, and the receive map sends each of its logical lanes to the receive lane that carries that far lane.
* Each width is the widest of x16, x8 and x4 that the lane count allows, narrowed to the larger of both dies' WIDTH limits.

Both dies compute both directions from the same data, so they agree without another message. For example, with far lane 6 dead, reversal and SPARE_EN on both dies, the partner maps logical lanes 0 to 15 onto its physical lanes 0 to 5 and 7 to 16, and our receive map gives logical lane 0 receive lane 17 and logical lane 15 receive lane 1. Logical lanes beyond the width read 31 in ``trn_lan_tx_map``, ``trn_lan_rx_map`` and ``trn_reg_rx_map``.

``trn_reg_good`` holds our receive lanes that passed, and ``trn_reg_reversed`` is set when the lowest aligned receive lane carries a higher far lane number than the highest one.

Sideband messages
-----------------

=============  ==================================================================================
Message        Use
=============  ==================================================================================
TRAIN_REQ      sent on leaving PLL: link-layer-reset flag, WIDTH limit, SPARE_EN, retrain, FEC_EN, epoch
LANE_RESULT    sent on leaving LTEST: good receive lanes in the partner's numbering, reversal
LINK_DOWN      sent when DISABLE is written while the link is not DOWN, and ends the step as well
TRAIN_DONE     handed to cd_sbd and never sent: ends the step at every restart (PLL from a state
               other than DOWN or SLEEP), on reaching ACTIVE and at every link loss
=============  ==================================================================================

TRAIN_ALIGN is not used. Received LINK_DOWN and RESET both count as link loss. A LANE_RESULT is accepted only in LTEST and RESULT, because the partner cannot have finished its lane test before that. Messages go out through a four-entry queue.

cd_sbd drops the TRAIN_REQ and LANE_RESULT it still holds when the step that formed them ends, so a stale request can neither start a training at the partner nor restart an ACTIVE one. We tell it where a step ends by a TRAIN_DONE in the message stream, queued in the cycle of the state change, so it sits behind every message of the old step and ahead of every message of the new one. A step holds at most one TRAIN_REQ and one LANE_RESULT, which cd_sbd relies on. On link loss, payload bit 0 of the TRAIN_DONE (or of our LINK_DOWN, on DISABLE and loss in the same cycle) is set. That tells cd_sbd that we have seen the LINK_DOWN or RESET it delivered, and it drops all our training frames until then.

Epochs
~~~~~~

Every training has an 8-bit epoch. A die that starts training by itself (TRAIN, RETRAIN, a time-out, a failed width or a failed wake) uses its last epoch plus one, and a die that answers a request adopts the epoch of the request. In PLL and REQ any TRAIN_REQ is taken, and the higher of the two epochs (modulo 256) becomes the epoch of the training. After REQ a TRAIN_REQ restarts training only if its epoch is newer than ours, and otherwise it is an answer to a request we have already matched and is ignored. Without this rule two dies that restart at slightly different times could keep restarting each other, because every restart sends a new request.

A die leaves REQ only after it has sent a TRAIN_REQ of the epoch it trains with. In PLL our request has not gone out yet, so a newer epoch is simply adopted. In REQ it has, with the older epoch, and the partner may still need one of its own epoch. That is the case when the partner took our request and then restarted on its own time-out or a failed map, because the restart clears the request it had. Adopting the newer epoch and going on to ALIGN would leave the partner waiting in REQ for a request that nobody sends. So REQ goes back to PLL with the newer epoch, ends the step and sends a TRAIN_REQ of that epoch, and the partner's request stays recorded for the next pass through REQ a few cycles later. That request carries the partner's own epoch, so it restarts nothing there. A partner that had not yet taken our older request takes it in REQ, keeps its higher epoch and ignores the second one.

For example, B's sideband frames are lost for a while after TRAIN on A. B follows A's request of epoch 1 and waits in ALIGN, where it times out and restarts with epoch 2, and its request of epoch 1 is dropped as stale. When the frames come through again, A is still in REQ of epoch 1 and takes B's request of epoch 2. A sends its own request of epoch 2 before ALIGN, B takes it in REQ, and both dies train on epoch 2.

Waking from SLEEP
-----------------

A wake keeps the lane maps of the last training and skips both sideband exchanges. From PLL the die goes straight to ALIGN, then to MARKER and SYNC, and LSTATE reads RETRAIN throughout. This only works while every lane of the saved maps is alive, and a transmit lane can die during the SLEEP handshake, in SLEEP or in the middle of the wake. The receiver behind a dead lane never deskews, and its partner waits in SYNC for a SYNC that does not come.

We catch this in two places, and both start a retrain with the lane test:

* When ALIGN has settled, every receive lane that passed the last lane test (``trn_reg_good``) must have locked again. A dead lane fails here. So does a good lane beyond the width, and the retrain then only drops it from the good lanes. Checking the good lanes costs one gate per lane, where a check through the saved receive map needed about 3,300 cells of lane selects.
* MARKER and SYNC together may take at most 2,047 cycles (``RESUME_W`` of 11 bits). A lane that dies after ALIGN stalls one of them on one die or the other. A normal wake needs under 200 cycles for both.

The fallback keeps the retrain flag and the clear link-layer-reset flag that the wake had, moves to the next epoch and goes to PLL, which now sends TRAIN_REQ. The partner is in ALIGN, MARKER or SYNC of its own wake, takes the newer request and follows. When both dies fall back on their own, both send the same epoch and each takes the other's request in REQ. The retrain then maps the dead lane out as any retrain does. For example, when transmit lane 0 of die A dies in SLEEP, die B falls back at the end of ALIGN, both dies run the lane test, and A to B comes back at x16 on lanes 1 to 16 with sequence numbers, replay buffers and credits kept. In the cd_lan bench, with its slow sideband, the whole wake then takes about 8,500 cycles.

Link-layer reset and link loss
------------------------------

The link-layer-reset flag is set only by reset (which includes the exit from OFF) and by link loss (LINK_DOWN or RESET from the sideband, DISABLE, or a fatal protocol error that cd_upk reports on ``upk_trn_fatal_err``), and it is cleared when a training reaches ACTIVE. When either TRAIN_REQ of a training carries the flag, ``trn_link_init`` pulses for one cycle on entry to ALIGN, several thousand cycles before the link comes up. A retrain (``rtx_trn_retrain``, RETRAIN, TRAIN, or a newer TRAIN_REQ while ACTIVE) starts at PLL with the flag as it stands, which is clear after a good training, drops ``trn_link_up`` and pulses ``trn_reg_retrain``, so both dies count every retrain whichever of them asked for it. A wake that falls back to a retrain pulses it too, on the die that times out or fails the lane check and on the partner whose wake or SLEEP the newer TRAIN_REQ ends. Link loss goes to DOWN, and the next training starts on TRAIN or on the partner's TRAIN_REQ.

TRAIN is taken as a retrain in ACTIVE because of a race with the partner's reset. When the partner's link domain is reset, its LINK_DOWN frame can still be on the sideband when software writes TRAIN on our side. Were TRAIN ignored in ACTIVE, the frame would then take us to DOWN and neither die would train. As a retrain, TRAIN takes us to PLL and REQ first, and a LINK_DOWN or RESET that arrives while we wait for the partner's request only makes us send the request again.

We keep a written TRAIN (``trn_keep``) until cd_sbd reports the partner's ACK of our TRAIN_REQ (a notice with opcode 3F and the request's payload, cleared only for our current epoch while training), until the partner's TRAIN_REQ answers it in REQ, or until the link is ACTIVE, and a LINK_DOWN or RESET that arrives meanwhile restarts training at PLL with the link-layer-reset flag instead of going to DOWN. This holds in every state, SLEEP and a wake included. The TRAIN_REQ sent then has the retrain flag clear, so a partner in DOWN takes it. This covers every order and offset of the race:

* the LINK_DOWN arrives in DOWN before TRAIN is written, and TRAIN starts a normal training;
* TRAIN is written in ACTIVE and the LINK_DOWN arrives in PLL or REQ, and we send the request again;
* TRAIN and the LINK_DOWN arrive in the same cycle, and the loss goes to PLL with a new epoch, as TRAIN in DOWN would;
* a retrain was already under way when TRAIN was written (a die whose partner stopped sending often retrains first), and the LINK_DOWN arrives in any training state, and we go to PLL;
* the partner's TRAIN_REQ arrives in DOWN in the same cycle as TRAIN with AUTO_TRAIN clear, and we train.

Our first TRAIN_REQ carries the retrain flag when TRAIN was written in ACTIVE, and a partner in DOWN ignores it as stale. A partner that has already left DOWN takes it, and the request we send after the LINK_DOWN is then no newer than the epoch it adopted and is ignored. A TRAIN written in the cycle in which the partner's request completes REQ counts as answered. These cases were worked through by hand. The cd_lan bench has no case for the race, and the top-level test ``train_linkdown_race`` covers it.

A TRAIN written in SLEEP, or in the cycle in which ACTIVE enters SLEEP, is kept and served by the wake, which is a retrain and clears the flag on reaching ACTIVE. A loss that arrives in SLEEP with the flag set restarts training with the next epoch, as from ACTIVE, and one that arrives during the wake keeps the epoch of the wake. Either way the wake's saved maps are dropped and the die runs a full training with the link-layer-reset flag. In ``cd_top`` the core clock is stopped in SLEEP, so a loss that arrived there reaches us in the first clocked cycle of the wake, when ``pwr_trn_sleep`` is already low. cd_pwr has seen the same loss, so it raises no ``pwr_trn_wake`` and reopens its ports at once, and the training we start is the only one. Without the flag such a loss goes to DOWN as everywhere else, and cd_pwr leaves the link there until TRAIN is written. For example, with the link in SLEEP, TRAIN written on A and B's link domain reset, B's LINK_DOWN restarts A's training, B takes A's request in DOWN under AUTO_TRAIN, and both dies are ACTIVE about 2,000 cycles after the wake in the cd_trn bench.

A training from PLL to SYNC must finish within 32,767 cycles (``TIMEOUT_W`` of 15 bits). The step timer starts again at every entry to PLL, so a die that joins the partner's newer attempt, restarts after a loss or times out has the whole time for the new attempt. A count carried over from the old attempt would make a die that has just joined time out a few hundred cycles later and restart its partner once more. A time-out, like a map with fewer than four lanes in WIDTH, restarts training at PLL with a new epoch and the link-layer-reset flag as it was. A retrain that times out is therefore retried as a retrain, and the link layers keep their state.

``cfg_train``, ``cfg_retrain``, ``cfg_disable`` and ``rtx_trn_retrain`` act on their rising edge. cd_trn runs on the gated core clock, so cd_reg holds ``cfg_train`` and ``cfg_disable`` until the gate passes an edge, and a RETRAIN written in SLEEP is served by the retrain of the wake. ``upk_trn_fatal_err`` is a one-cycle pulse and is handled as DISABLE, so LINK_DOWN goes to the partner and the die returns to DOWN.

FEC mode
--------

``trn_fec_on`` is the FEC mode of the link, and cd_fec, cd_rtx, cd_pck, cd_lan and cd_reg all follow it. It is a flop (``neg_fec``) that resets to zero. On leaving PLL for REQ we store ``reg_trn_fec_en`` as ``own_fec`` and send the same value in bit 5 of TRAIN_REQ, and the partner's bit is stored as ``prt_fec`` with the rest of its request. In REQ, when the partner's request has arrived and either request carries the link-layer-reset flag, ``neg_fec`` takes ``own_fec | prt_fec``. This is the same cycle in which ``trn_link_init`` is set, so the mode and the link-layer reset always go together.

The mode is written only in REQ, where both lane modes are QUIET, so it never changes while our transmitter sends data or our receiver takes it. The partner changes its mode in its own REQ, which it also reaches only with its lanes quiet. Both dies OR the same two bits, so they agree. DOWN, a retrain and a wake from SLEEP leave the flop alone, and a wake does not pass through REQ at all. A reset of the link domain clears it, and the training that follows carries the link-layer-reset flag, so FEC_EN is sampled again after OFF as well.

===========================  =====================================================================
Event                        ``trn_fec_on``
===========================  =====================================================================
link-layer initialisation    own FEC_EN OR the partner's, both as sent in this training's TRAIN_REQ
retrain                      kept, whatever FEC_EN now says
SLEEP and the wake from it   kept
link loss, to DOWN           kept until the next training sets it
``lrst_n``                   zero until the next training sets it
===========================  =====================================================================

The checker asserts that ``trn_fec_on`` changes only with ``trn_link_init`` and never while the transmit lane mode is DATA, in that cycle or the one before.

The lane test with FEC on allows up to CD_LINK_CFG.LT_THRESH bad words per lane-test block. That count lives in cd_lan, which reports the lanes that pass on ``lan_trn_ltest_ok`` as before, so cd_trn does not change with it.

Width change
------------

``cd_trn_wch`` changes the width of each direction while the link is ACTIVE. Training sets both widths, and on every exit from ACTIVE (retrain, link loss, SLEEP) they return to the trained ones and any change under way is dropped.

The transmit side follows ``pwr_trn_width``, clamped so that it is never wider than the trained width. One change runs at a time.

=====  ============================================================================================
State  Work
=====  ============================================================================================
IDLE   waits until the clamped request differs from the current transmit width
WAKE   for a widening only: asks for the lanes of the new width on ``trn_pwr_lane_en``, lets eight
       cycles pass and waits for ``pwr_trn_lanes_up``
SEND   offers the width LM slot on ``trn_pck_wlm_*`` (subtype 2, new width, current epoch). When
       cd_pck takes it, ``trn_lan_tx_width`` (and so ``trn_rtx_width``) moves to the new width
ACK    waits for ``rtx_trn_wlm_done``, then drops the lanes above a narrower width to P1
=====  ============================================================================================

cd_rtx decides on which beat the wire actually switches, so ``trn_lan_tx_width`` is the width of the newest flit, not the width on the wire. ``trn_lan_tx_run_width`` tells cd_lan which lanes to keep running. It rises to the new width when a widening leaves WAKE, so the woken lanes send SYNC before the LM, and it falls to a narrower width in ACK, together with the lane power request. ``trn_pwr_narrow`` is high while the transmit width is narrower than trained or a change is under way. In ACTIVE ``trn_pwr_lane_en`` holds the physical lanes that carry the logical lanes below the powered width. That is the run width, except that a widening asks for the new width from the cycle it leaves IDLE and a narrowing gives up the old lanes in the cycle of ``rtx_trn_wlm_done``. The checker asserts that a lane is dropped in ACTIVE only on ``rtx_trn_wlm_done``, and that a link that is not narrowed asks for exactly the lanes of its map.

The receive side takes every width LM delivered by cd_upk whose epoch equals the current training epoch and whose width is not wider than the trained receive width, and moves ``trn_lan_rx_width`` in the next cycle. An LM from before a retrain carries an older epoch and is ignored, because both dies agree on the epoch of a training.

The width registers (``trn_reg_tx_width``, ``trn_reg_rx_width``) report the current widths.

Ports added for the width change:

========================  ===  ======================================================================
Port                      Dir  Use
========================  ===  ======================================================================
``pwr_trn_width``         in   width the policy asks for
``trn_pwr_narrow``        out  transmit narrower than trained, or a change under way
``trn_lan_tx_run_width``  out  width of the lanes cd_lan keeps running
``trn_pck_wlm_valid``     out  width LM slot waiting for cd_pck
``trn_pck_wlm_data``      out  the LM header slot (128 bits)
``pck_trn_wlm_ready``     in   cd_pck took the slot
``upk_trn_wlm_valid``     in   a width LM arrived in an accepted flit
``upk_trn_wlm_width``     in   its width field
``upk_trn_wlm_epoch``     in   its epoch field
``rtx_trn_wlm_done``      in   a cumulative ACK covers our LM flit and the wire is at the new width
========================  ===  ======================================================================

The cd_lan case ``width`` drives the receive half through cd_trn. Die B's cd_trn takes each width LM on ``upk_trn_wlm_*`` with the current epoch and must move ``trn_lan_rx_width`` to the new width. The transmit half has no unit test. ``pwr_trn_width`` stays at x16 in every cd_lan case, and the bench forces die A's run width and beat tag itself, so the policy request, the LM slot and the wait for ``rtx_trn_wlm_done`` run only in the top-level width tests.

Unit testbench
--------------

The bench in ``dv/unit/cd_trn`` trains two cd_trn instances against each other. Each die has a model of its lanes instead of cd_lan. Each transmit lane reaches P0 with its PLL locked 60 cycles after it is enabled, and ``pwr_trn_lanes_up`` follows through two registers, as in cd_pwr. A receive lane aligns once the far transmit lane feeding it is live (enabled, locked and not dead) and both ends have left QUIET, and it reports that far lane, counted downwards when the direction is reversed. A lane that aligns stays good through the lane test unless its far lane goes off. Deskew and SYNC finish after a fixed number of cycles with both dies in the right modes. The sideband delivers messages in order after 150 to 600 cycles, and a die reset flushes it and sends LINK_DOWN to the partner, as cd_sbd does. A case can also lose every frame of one die for a while, ACKs included. The frames then wait, as cd_sbd would keep retrying them, and a step end drops the TRAIN_REQ and LANE_RESULT still waiting, as cd_sbd voids them.

Throughout every case the bench also checks the step ends towards cd_sbd. Every LINK_DOWN or RESET a die is given must be answered by exactly one TRAIN_DONE or LINK_DOWN with bit 0 set, a step must hold at most one TRAIN_REQ and one LANE_RESULT, and a die that has been ACTIVE for four cycles must have ended the step of its last training message and answered every LINK_DOWN. Every case must see step ends from both dies.

In every case the bench works out the map of each direction from the case (good lanes in increasing order, the repair lanes only with SPARE_EN on both dies, the width from the lane count and both limits) and checks ``trn_pwr_lane_en`` in every cycle: none in DOWN, all 18 while training, and exactly the planned lanes in ACTIVE and SLEEP. Every training must reach the planned widths, and a wake with no lane lost must send no TRAIN_REQ.

The expected mode comes from the case itself (the FEC_EN values set before a training from DOWN), never from the design. Throughout every case the bench also checks that each TRAIN_REQ carries its sender's FEC_EN in bit 5, and that ``trn_fec_on`` changes only in a cycle with ``trn_link_init`` and outside data mode.

==============  ============================================================================================
Case            Sequence
==============  ============================================================================================
negotiate       FEC_EN pairs 00, 10, 11, 00, 01, 00, 11, 01, 10 on dies A and B, each trained from DOWN and
                then disabled. The mode must be the OR on both dies, and kept in DOWN.
hold            trained with FEC_EN on A only, then FEC_EN cleared: RETRAIN on A, a retrain from B's cd_rtx,
                SLEEP with the lanes powered down and a wake, and one more retrain keep FEC on. Then the
                other way round with FEC_EN set later on both dies. DISABLE and TRAIN finally switch it.
relink          the mode is sampled again after DISABLE, after a reset of die B and after two resets of
                die A, and a reset die reads zero until it trains again
random          16 steps from ACTIVE (retrain from either die, a wake, DISABLE and TRAIN, or a reset of
                either die and TRAIN), with both FEC_EN bits drawn again before each step
lanes           eight trainings from DOWN, each followed by a retrain and a wake: x8 on A with spares on
                both dies, x4 on B, x16 with spares on both dies and no lane dead, then random limits,
                SPARE_EN bits and up to two dead transmit lanes per die, with reversal drawn per
                direction every time
keep_ack        TRAIN on A kept until B's ACK, then B's reset with the request taken (both stay DOWN),
                and a notice of an earlier epoch that leaves the TRAIN kept through B's reset
restart_outage  TRAIN on A with every frame of B lost for 34,000 to 38,000 cycles and a fixed sideband
                delay of 300 cycles, so that B follows A's time-out request a few hundred cycles before
                its own time-out would come. Three more rounds draw the delays, an outage start of up to
                900 cycles after TRAIN and a length of 5,000 to 40,000 cycles. Both dies must be ACTIVE
                within 52,767 cycles (one time-out and one training) of B's frames coming back.
restart_adopt   TRAIN on A in ACTIVE with B's frames lost, then B's sideband restarts and its RESET
                restarts A's kept TRAIN on the same epoch. B times out on its own while A waits in REQ,
                and A must send a request of B's newer epoch. ACTIVE within 20,000 cycles of B's time-out.
                Two rounds.
sleep_loss      eight rounds with AUTO_TRAIN on both dies: TRAIN on A or B in SLEEP or as SLEEP is
                entered, then a link reset of the other die whose LINK_DOWN or RESET (drawn per round)
                arrives in SLEEP or during the wake. The die with the TRAIN must send a TRAIN_REQ with the link-layer-reset
                flag and the retrain flag clear, and both dies must be ACTIVE within 20,000 cycles of
                the wake, with the link layers initialised.
==============  ============================================================================================

Each case runs with seeds 1 and 2 (``random``, ``lanes`` and ``sleep_loss`` also with 3), in under a second. A retrain in the bench must not pulse ``trn_link_init``, and a training from DOWN must.

Verification
------------

``cd_trn_chk`` asserts the rules of the kept TRAIN in the unit bench and in every top-level test. The flag may fall only on a notice of the current epoch while training, when the partner's request completes REQ, on reaching ACTIVE, or when DISABLE or a fatal error takes the die DOWN. A LINK_DOWN or RESET that arrives with the flag set, or with TRAIN written in the same cycle, must restart at PLL with the flag still set and the link-layer-reset flag set, keeping the epoch of a training under way and taking the next one from DOWN, ACTIVE or SLEEP, and any other loss must go DOWN. ``a_req_epoch`` checks that REQ completes only after our TRAIN_REQ of the current epoch was queued in the step, and ``a_timer_start`` that the step timer reads zero on every entry to PLL. The same rules, except the timer, are proved on cd_trn with every input free (Formal proofs, cd_trn).
