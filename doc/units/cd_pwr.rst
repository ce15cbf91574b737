cd_pwr: power controller
========================

cd_pwr owns the clock enables of the link domain, the power request of every lane, the Q-Channel and the SLEEP and OFF handshake with the partner. It runs transmit STANDBY on its own, picks the transmit width it would like (the width policy) and enters SLEEP or OFF only through the Q-Channel, agreed with the partner over the sideband.

The unit has four parts besides its top level. On the free-running ``lclk`` sit the lane power requests (``cd_pwr_lane``), transmit STANDBY (``cd_pwr_stby``), the width policy (``cd_pwr_wpol``) and the link-domain half of SLEEP and OFF (``cd_pwr_slp``). The Q-Channel and the partner handshake (``cd_pwr_qch``) run on ``aclk``. Every signal between the two clocks passes through a ``cd_sync`` in ``cd_pwr`` itself, and every synchronizer takes its input from a flop of the source clock, never from a decode. A decode of a multi-bit state can pass through a value it never holds while the state changes, and the synchronizer may catch exactly that value. The one exception is the OR of the port valids, explained below.

Clock crossings
---------------

=========================  ===========  ==========  =============================================================
Synchronizer               Direction    Reset       Signals
=========================  ===========  ==========  =============================================================
``u_to_lclk``              to ``lclk``  ``lrst_n``  SLEEP request, OFF flag, port block, wake for cd_trn, hold
``u_off_to_lclk``          to ``lclk``  ``arst_n``  P3 override (link domain held for OFF)
``u_standby_en_sync``      to ``lclk``  ``lrst_n``  CD_PWR_CFG.STANDBY_EN
``u_to_aclk``              to ``aclk``  ``arst_n``  STANDBY active, quiet, link up, link domain asleep, port work
``u_handshake_to_aclk``    to ``aclk``  ``arst_n``  own retrain asked, receive width trained, cd_trn in DOWN
=========================  ===========  ==========  =============================================================

On the ``aclk`` side the hold is the port block flop itself, because the ports are closed for exactly as long as the handshake is open. On the ``lclk`` side the STANDBY state, ``trn_link_up``, the receive-width compare and the DOWN report are each registered before they cross. The other configuration fields that cd_pwr uses on ``lclk`` come through the configuration bundle of cd_reg, which is already in ``lclk``, and QSTATE and the two power timers are used on ``aclk`` only.

After any release of the link-domain reset, the port block and the hold read 0 for the two cycles of ``u_to_lclk`` before the ``aclk`` value arrives. That is what a reset of the link domain alone needs, because its first cycle is a normal one and a request taken in it is answered with SLVERR. At an OFF exit, though, a request taken in those cycles would be lost to SLVERR while the link is about to train. ``pwr_port_block`` and ``pwr_trn_hold`` are therefore also held high by the P3 override, which ``cd_pwr_qch`` raises before the link domain powers down and clears only once that domain is out of reset again. The override reaches ``lclk`` through ``u_off_to_lclk``, which is reset by ``arst_n`` alone and so carries it through the reset and its release. It falls at least two ``aclk`` cycles after the release, when the block from ``u_to_lclk`` has long arrived.

The OR of the port valids (``port_pwr_valid``) goes into ``u_to_aclk`` with no ``lclk`` flop in front. The SoC may stop our ``lclk`` in Q_STOPPED, and new work must still raise QACTIVE then, or the SoC never lets us out and the request waits for ever. A flop on ``lclk`` would never take the new valid. The path is safe without one because each valid is a flop output of the SoC's master. Their OR can dip low for a moment while one valid falls and another rises, but it never shows a 1 that no valid has, so the synchronizer at worst sees real work a cycle early or late. While we sleep nothing is in flight and the ports are closed, so a valid that has risen stays high until they reopen. The checker asserts both while the link sleeps: a valid that was high stays high, and QACTIVE is high five ``aclk`` cycles after a valid. Work must also be seen in OFF, so the OR of the valids in ``cd_top`` must stay powered while the link domain is off.

``u_off_to_lclk`` runs on ``lclk`` but must stay powered in OFF. Its input equals its reset value when ``arst_n`` rises, so its reset release needs no synchronizer on ``lclk``.

Lanes
-----

Every lane in ``trn_pwr_lane_en`` is asked for P0 and every other lane for P1, except that all lanes go to P1 while the transmitter is in STANDBY and to P2 (SLEEP) or P3 (OFF) while the link sleeps. ``pwr_trn_lanes_up`` is high when every enabled lane acknowledges P0 with its PLL locked, at least one lane is enabled and the link is not asleep. Requests and the lanes-up report are registered, so ``pwr_trn_lanes_up`` follows the PHY two ``lclk`` cycles later. After ``lrst_n`` every lane is requested in P1.

In OFF the link domain is held in reset, cd_pwr's own ``lclk`` logic with it, so the P3 request is then driven from an ``aclk`` flop through a mux in front of ``phy_pwr_req``. The mux switches only while both inputs ask for P3, and on release from P3 to the reset value P1, so a single bit changes. The PHY must therefore take ``phy_pwr_req`` as a level that can change outside ``lclk`` in OFF.

Transmit STANDBY
----------------

STANDBY is entered per die, for its own transmit direction, with no handshake. The partner's receiver stays on.

=========  =====================================  ===================================================
State      Outputs                                Leaves when
=========  =====================================  ===================================================
ON         ``pwr_rtx_tx_on`` and                  idle for the idle time: to DRAIN
           ``pwr_tx_clk_en`` high, lanes P0
DRAIN      ``pwr_rtx_tx_on`` low, clock and       any wake cause: back to ON; after 5 cycles: to OFF
           lanes still on
OFF        clock gated, all lanes P1              any wake cause: to WAKE
WAKE       clock on, enabled lanes P0             every enabled lane in P0 with its PLL locked: to ON
=========  =====================================  ===================================================

The transmitter counts as idle in a cycle when ``trn_link_up`` and STANDBY_EN (``cfg_standby_en``, two ``lclk`` cycles late through its synchronizer) are high, ``axs_pwr_idle``, ``axm_pwr_idle``, ``pck_pwr_idle``, ``crd_pwr_idle`` and ``rtx_pwr_idle`` are high, and ``rtx_pwr_tx_busy`` and ``port_pwr_valid`` are low. ``upk_pwr_idle`` and ``stm_pwr_idle`` are left out on purpose. Data held for our own output ports, for example behind a stalled ``m_axis`` sink, gives the transmitter nothing to send, and the rows it frees later make credits owed, which wake the transmitter through cd_crd. Because cd_stm reports both of its halves in one ``stm_pwr_idle``, we take ``port_pwr_valid`` (any valid at our own request ports) for its transmit half. A stream packet therefore starts the wake with its first beat at ``s_axis``, not some 16 cycles later when cd_stm hands the gathered segment to cd_pck. The SLEEP and OFF handshake and the width policy still look at all seven units. Anything else is a wake cause, which covers new data, NAKs, duplicates, owed ACKs and credits (all reported through ``rtx_pwr_tx_busy``), a link that leaves ACTIVE and STANDBY_EN being cleared. The idle time is ``cfg_idle_timer`` cycles (CD_PWR_CFG.IDLE), with a floor of 8, because at x4 the last beat taken by cd_lan needs four cycles to leave. DRAIN keeps the clock and lanes on for a few more cycles for the same reason. While SLEEP or OFF is being entered or left the machine is held in ON.

``pwr_rtx_tx_on`` is high out of reset and in every state but STANDBY, including training, because cd_lan sends SYNC only while it is high. Its rise at the end of a wake makes cd_lan send SYNC on every active lane before the next flit.

Each wake reports on ``pwr_reg_wake_valid`` and ``pwr_reg_wake_lat`` (both ``lclk``) the cycles from the first cycle of the wake cause to the rise of ``pwr_rtx_tx_on``, less the cycles in which the PHY had been asked for P0 and had not yet acknowledged every enabled lane. With the PHY answering in a fixed time the figure is 3 cycles: one to see the cause, one to register the lane requests and one to turn the transmitter on. The SYNC word and the first flit come after it. A wake from DRAIN, with the lanes still on, is not reported.

SLEEP and OFF
-------------

The handshake runs on ``aclk`` in ``cd_pwr_qch``. The die whose SoC lowers QREQn is the initiator and the other die is the partner.

1. The initiator raises ``pwr_port_block``, waits eight ``aclk`` cycles for the closure to reach the ports and the quiet report to settle, and then waits until the link domain is quiet.
2. It sends PWR_REQ with the target state from CD_PWR_CFG.QSTATE (3 gives OFF, any other value SLEEP).
3. The partner closes its own ports, waits the same eight cycles and answers PWR_ACCEPT once it is quiet, but not before 376 cycles after PWR_REQ arrived. Its PWR_ACCEPT cannot start on the wire earlier anyway, because the ACK of PWR_REQ and the quiet time after it come first (384 cycles), and waiting makes the partner commit as its PWR_ACCEPT starts rather than a whole ACK frame before. If it is not quiet within a quarter of its own CD_PWR_TMR.QACCEPT it answers PWR_DENY and reopens its ports. After PWR_ACCEPT it is committed: its ports stay closed and new work at them is remembered as a wake request.
4. The initiator checks again that it is quiet, sends PWR_ACCEPT back to the partner and enters the state. The partner enters the state when that PWR_ACCEPT arrives.
5. The initiator pulls QACCEPTn low once its own link domain is asleep and the sideband has delivered its PWR_ACCEPT (``sbd_pwr_busy`` low). Without the second condition the SoC could raise QREQn at once, and the initiator's link would wake and retrain on its own while the partner, whose PWR_ACCEPT was still on the wire, went to sleep under new traffic.

The link domain is quiet when every ``*_pwr_idle`` input is high, ``rtx_pwr_tx_busy`` is low, ``trn_link_up`` is high and no width change is under way, all for at least 16 ``lclk`` cycles in a row. The 16-cycle filter makes a short burst of activity last long enough to be seen through the two-flop synchronizer on the slower ``aclk``. A width change is under way while ``trn_pwr_narrow`` is high and cd_trn's transmit width (``trn_pwr_tx_width``) differs from ``pwr_trn_width``. For a request of x16 that covers the whole change, because cd_trn clears ``trn_pwr_narrow`` only once it is back at its trained width and idle. For a narrower request it covers the lane wake and the wait for cd_pck to take the LM, and the LM flit itself then keeps cd_rtx busy until it is acknowledged.

From the moment ``cd_pwr_qch`` leaves its idle state (QREQn taken at the initiator, PWR_REQ received at the partner) until it is back there, it raises ``qch_busy``, which reaches ``lclk`` as ``pwr_trn_hold``. This holds the width policy at its current width and holds back every retrain this die asks for itself. A change that started just before the hold took effect is caught by the quiet check, since the eight settle cycles are longer than the synchronizer and the 16-cycle filter together. So no width change starts during a handshake, and one already under way is acknowledged before PWR_REQ or the answer goes out. The partner's own hold starts only when PWR_REQ arrives, some 300 cycles after its first bit, and a narrowed partner that reaches the end of its idle time in between would send a width LM with PWR_REQ already on the wire. The initiator therefore also waits for ``qch_rx_full``, which is high while the receive width (``trn_pwr_rx_width``) equals the width it had in the first cycle of ACTIVE, that is the partner's trained transmit width. A quiet partner gets there after its own idle time and then has no reason to change width again. Without this, a partner that had accepted could return to x16 after its idle time and leave the width LM flit unacknowledged while both dies went to sleep, to be replayed on the timer after the wake.

The sideband sets the pace of the handshake. A frame and its quiet time take 384 ``aclk`` cycles, and the partner must send the ACK of PWR_REQ before its answer, so PWR_ACCEPT arrives about 900 cycles after PWR_REQ starts. A partner that is not quiet denies after a quarter of QACCEPT, so its PWR_DENY arrives about 1,550 cycles after PWR_REQ starts at the reset QACCEPT of 4,096. A frame that fails its CRC is sent again 1,536 cycles after it first started, which moves either answer out by that much (about 2,450 and 3,100 cycles). QACCEPT resets to 4,096 so that one retried frame still leaves about 1,000 cycles of margin. At the earlier 1,024 the margin was about 100 cycles, and one retry turned the request into a deny.

The initiator's answer time starts with the first bit of PWR_REQ on the sideband wire, as the specification defines it. cd_sbd pulses ``sbd_pwr_req_start`` in the cycle its serializer takes a PWR_REQ frame, and the first bit follows one cycle later. Until that pulse the timer is held at zero. This matters because the frame can wait a long time after cd_pwr hands it over. It waits in our queue while a training or register frame ahead of it is unacknowledged (with one retry, over 3,000 cycles), and once cd_sbd has taken it, behind an ACK we owe and the quiet time (up to 384 cycles). For example, with QACCEPT at 700, a PWR_REQ taken 300 cycles before its first bit and a PWR_ACCEPT that arrives 610 cycles after it, the request is accepted. A timer started when cd_sbd took the frame would have denied it 210 cycles early. QDENY rises QACCEPT + 1 cycles after the first bit when no answer has come. A retry of PWR_REQ does not restart the timer. A pulse counts only once cd_sbd has taken our PWR_REQ from ``pwr_sbd_*``, because before that it can come from the retry of an earlier PWR_REQ that still waits for its ACK while our new one waits behind the PWR_ABORT of the earlier request.

Retrains need care, because a retrain on one die while the other sleeps leaves the link split (one die in SLEEP, the other training) until the SoC happens to wake it. cd_trn therefore does not start a retrain of its own (a RETRAIN write or a request from cd_rtx) while ``pwr_trn_hold`` is high. It keeps it owed, and cd_pwr sees the same request on ``cfg_retrain`` and ``rtx_pwr_retrain`` and passes it to ``cd_pwr_qch`` as ``qch_retrain``. A die that is not committed ends the handshake on it: in ST_CLOSE the initiator denies without a message, in ST_ASK it sends PWR_ABORT and denies, and in ST_CHECK the partner sends PWR_DENY without waiting for its answer time. ``qch_busy`` then falls and cd_trn starts the owed retrain. The partner's TRAIN_REQ reaches the other die, and that die's link leaving ACTIVE ends the handshake there too: an initiator in ST_ASK aborts and a partner in ST_CHECK denies as soon as ``qch_link_up`` is low. A committed die (ST_COMMIT, or ST_ENTER and later) ignores ``qch_retrain``. Its owed retrain is dropped when cd_trn enters SLEEP, because the exit retrains anyway, and it starts as soon as the hold falls if the handshake ends in an abort instead. For example, with RETRAIN written on the partner 40 cycles after it sent PWR_ACCEPT, the initiator still enters SLEEP, the partner follows on the initiator's PWR_ACCEPT, and the retrain happens on the wake. Written 40 cycles before, it turns into PWR_DENY.

The second PWR_ACCEPT, from the initiator to the partner, is our own addition to the message flow. Without it a partner that entered the state at once could go to sleep while the initiator, on its recheck, gives up, and the link would then need a full retrain. With it the partner's link stays up until the initiator has committed.

The initiator denies the request (QDENY high until QREQn rises, ports reopened) in these cases:

============================================================  ============
Case                                                          Message sent
============================================================  ============
not quiet, or receive width not trained, within QACCEPT        none
no answer within CD_PWR_TMR.QACCEPT of PWR_REQ's first bit     PWR_ABORT
PWR_DENY received                                              PWR_ABORT
PWR_ACCEPT received but no longer quiet (a replay, say)        PWR_ABORT
PWR_REQ not started within four times QACCEPT of queuing       PWR_ABORT
own retrain asked before PWR_REQ is queued                     none
own retrain asked, or link out of ACTIVE, while waiting        PWR_ABORT
============================================================  ============

While the partner's auxiliary domain is held in reset, nothing leaves our sideband queue, which holds four frames. Each request then adds a PWR_REQ and its PWR_ABORT, so the third request can find the queue full when its deny is due. The deny does not wait for room. The PWR_ABORT is owed instead, and it is queued before the next request may queue its PWR_REQ, so every PWR_REQ on the wire is still followed by its PWR_ABORT. A request does not need room in the queue to start closing its ports. Once it is quiet and only room holds its PWR_REQ back, the PWR_REQ counts as queued, so the deny comes four times QACCEPT later with no message if room never appears. PWR_DENY carries the target of the request it refuses, and PWR_ABORT and WAKE carry no payload.

A committed partner reopens its ports on PWR_ABORT or when its link goes down. A PWR_REQ that arrives while a die is itself asking, committed or asleep is answered with PWR_DENY, so two dies that ask at the same time both deny. A Q-Channel request on a die that is serving the partner's request, or is asleep because of it, is denied at once.

Entry in the link domain (``cd_pwr_slp``, ``lclk``) takes these steps: ``pwr_rtx_tx_on`` falls, eight cycles later ``pwr_trn_sleep`` rises and cd_trn parks in SLEEP (lane modes QUIET, LSTATE SLEEP), four cycles later every lane is asked for P2 or P3, and once every lane acknowledges ``pwr_core_clk_en`` falls. The partner's receiver sees electrical idle on our lanes as it does in STANDBY. For OFF, ``cd_pwr_qch`` then switches the lane requests to its own P3 flop, raises ``pwr_lnk_hold`` and lowers ``link_pwr_en`` in the next cycle.

Exit starts when QREQn rises at the initiator, which sends WAKE, or when WAKE arrives at the partner. From SLEEP the core clock, the lanes and ``pwr_trn_sleep`` are released together, and cd_trn relocks the lanes and repeats ALIGN, MARKER and SYNC on its saved maps, keeping link-layer state. From OFF ``link_pwr_en`` rises, the link domain gets 16 ``aclk`` cycles of power before ``pwr_lnk_hold`` falls, and once the link domain is out of reset ``pwr_trn_wake`` rises and cd_trn starts a full training from DOWN with the link-layer-reset flag set. The initiator raises QACCEPTn when its link domain is awake again, before the link has retrained. Both dies keep their ports closed until ``trn_link_up`` returns, so nothing is accepted that a reinitialised link layer would answer with SLVERR. This holds from the first cycle after the link domain leaves reset (see Clock crossings).

The initiator leaves only on QREQn rising, because the SoC may have stopped our clocks in Q_STOPPED. A WAKE from the partner, or new work at our own ports while asleep (``port_pwr_valid``), raises QACTIVE so that the SoC can let us out. The partner wakes on the initiator's WAKE. New work at the partner's ports, including work that arrived while it was committed, makes it send WAKE to the initiator once it is asleep, and it then sleeps on until the initiator's own WAKE comes back. Both dies therefore start their retraining within one sideband message of each other, and crossing WAKE messages are harmless because a die that is awake ignores WAKE.

Link loss during a handshake or in SLEEP is seen as a reset of our own link domain, or as the partner's LINK_DOWN or RESET frame, which cd_sbd reports on ``sbd_pwr_lost``. A sleeping partner then wakes as it would on WAKE, and a sleeping initiator raises QACTIVE and waits for QREQn. Once awake, either die reopens its ports at once instead of waiting for ``trn_link_up``, and after OFF it does not start a training, because after link loss the link stays DOWN until TRAIN is written and new requests must be answered with SLVERR. In OFF both link domains are held in reset on purpose and LINK_DOWN is then expected, so there only RESET counts as loss.

A loss can also start in our own link layer while the wake is under way. For example, DISABLE written in SLEEP takes cd_trn DOWN as soon as its clock runs again, and a fatal protocol error does the same. No partner message reports this to us, so ``cd_pwr_qch`` watches cd_trn itself. cd_trn enables no lane only in DOWN, and ``trn_pwr_lane_en`` all zero is registered on ``lclk`` and synchronized as the DOWN report. Once the report has been low after the wake began (ST_EXIT or later), a return to DOWN reopens the ports at once. After OFF, cd_trn starts in DOWN and leaves it on ``pwr_trn_wake``, which is why the report must first have been low.

Outside SLEEP and OFF, QACTIVE is high while the link domain is not quiet or a port has work, and falls after CD_PWR_TMR.QACTIVE_IDLE ``aclk`` cycles without either. It is high out of reset.

``pwr_reg_pstate`` (``aclk``) reads OFF or SLEEP from the cycle the link domain is asleep until it starts to wake, STANDBY while ``cd_pwr_stby`` is outside ON and ACTIVE otherwise. A STANDBY of a few ``lclk`` cycles can therefore show for about one ``aclk`` cycle.

Ports added for SLEEP and OFF
-----------------------------

======================  ===  ===========================================================================
Port                    Dir  Use
======================  ===  ===========================================================================
``port_pwr_valid``      in   OR of AWVALID, WVALID, ARVALID at ``s_axi``, TVALID at ``s_axis`` and
                             ``s_flit_valid``; synchronized to ``aclk``
``pwr_trn_sleep``       out  ``lclk``, parks cd_trn in SLEEP from ACTIVE, released to retrain on saved maps
``pwr_trn_wake``        out  ``lclk`` level, its rising edge starts a training in DOWN after OFF
``sbd_pwr_busy``        in   ``aclk``, a frame taken from cd_pwr waits for the partner's ACK
``sbd_pwr_req_start``   in   ``aclk`` pulse, the serializer takes a PWR_REQ frame (first bit next cycle)
``sbd_pwr_lost``        in   ``aclk`` pulses, bit 1 a RESET frame received, bit 0 a LINK_DOWN frame
``pwr_trn_hold``        out  ``lclk`` level, a handshake is open: cd_trn holds its own retrains
``cfg_retrain``         in   ``lclk`` pulse, RETRAIN written (the same signal cd_trn takes)
``rtx_pwr_retrain``     in   ``lclk``, retrain request of cd_rtx, ``rtx_trn_retrain``; rising edge counts
``trn_pwr_tx_width``    in   cd_trn's transmit width, ``trn_reg_tx_width``
``trn_pwr_rx_width``    in   cd_trn's receive width, ``trn_reg_rx_width``
======================  ===  ===========================================================================

Width policy
------------

``cd_pwr_wpol`` drives ``pwr_trn_width``, the transmit width it would like cd_trn to use. With ``cfg_wpol_en`` clear, or while the link is not up, it asks for x16 and keeps no state. A width change itself (wake lanes, width LM, switch) belongs to cd_trn and cd_rtx.

Load is measured over windows of ``CD_WPOL_CFG.WINDOW`` ``lclk`` cycles. Each data flit sent (``rtx_pwr_flit_sent``, replays included) and each data flit accepted (``rtx_pwr_flit_acc``) counts four beats, except the flits that carry a width LM and their replays, and the load of a direction is its beats in percent of the window, that is in percent of x16. The larger of the two directions is used, because each direction carries the other's ACKs and credits. A cycle is busy when any unit reports work (an ``*_pwr_idle`` input low) or ``rtx_pwr_tx_busy`` is high, and busy cycles only matter for the idle time below.

No multiplier or divider is used. Every flit adds 400 to the sum of its direction and every cycle adds the X8 and X4 percentages to two threshold sums, so at the end of a window ``beats * 100 < window * percent`` becomes a plain compare of two sums. The compare runs in two register stages after the window ends, and the width changes in the third cycle.

==========  ========================================  ========================================
Width now   Narrower when the load is                 Wider when the load is
==========  ========================================  ========================================
x16         below X4: x4; below X8: x8                (already widest)
x8          below X4: x4                              at least 1.5 x X8: x16
x4          (already narrowest)                       at least 1.5 x X8: x16; 1.5 x X4: x8
==========  ========================================  ========================================

The factor of 1.5 is our hysteresis. With the reset thresholds (30 and 12 percent) a link narrowed to x8 widens again at 45 percent of x16, which is 90 percent of what x8 carries, so a steady load near a threshold does not toggle the width every window. A window in which no data flit was counted either way keeps the width, even if it was busy with control flits.

Three causes ask for x16 at once and restart the window: a backlog above ``CD_WPOL_THR.BACKLOG`` slots on ``pck_pwr_backlog``, ``stby_due`` from ``cd_pwr_stby``, and an idle time. The idle time is the same ``CD_PWR_CFG.IDLE`` cycles (at least 8) that STANDBY waits for, but ``cd_pwr_wpol`` counts it itself, whether or not STANDBY is enabled. A window therefore only completes within a run of traffic without such a gap. For example, 16 reads 200 cycles apart at the reset idle time of 16 cycles never complete a window. If they did, their load of a few percent would take the link to x4, and the next AR would wait behind x4 flits and a width change. Light traffic with short gaps does narrow: with an idle time of 64 cycles, one-beat stream packets every 48 cycles fill every window of 512 cycles at about 8 percent and take the link to x4.

We first counted only busy cycles in the window, so that idle time would not dilute the load. Together with the idle-time rule that made bursty light load look heavy (a 1 KiB packet keeps the die busy for about 80 cycles, which reads as 20 percent), so it never reached x4. The idle-time rule alone keeps an idle link at x16, so the window now counts every cycle.

Width LM flits are left out because otherwise an idle link does not stay at x16. The return after the idle time sends a width LM in a data flit, and its busy cycles start a window on both dies that counts the flit. With an idle time longer than the window (2,048 and 256 cycles, say) that window completes, its load of under one percent narrows both directions again, and the idle link swings between x16 and a narrow width every idle time plus window. cd_pck marks the LM flit on ``pck_pwr_wlm`` in the cycle cd_rtx takes it (``rtx_pwr_new_ready``), and the next ``rtx_pwr_flit_sent`` that is not a replay is then that flit, so it is skipped. A replay of the LM flit is flagged by cd_rtx on ``rtx_pwr_lm_replay`` beside its ``rtx_pwr_flit_sent`` and is skipped as well, because an LM flit lost on the idle link of the example above would otherwise be replayed by the timer into the window and narrow the link again. A replay neither counts nor takes the mark of a newer LM flit. On receive, cd_upk reports the LM on ``upk_pwr_wlm`` two cycles after cd_rtx has pulsed ``rtx_pwr_flit_acc`` for its flit, so accepted flits are counted three cycles late and the one an LM report claims is skipped. Flits are at least four cycles apart, so the report never meets the wrong flit. A mark or a report in the same cycle as another flit has both effects: the other flit is counted or skipped by the mark that was already there, and the new mark waits for its own flit. A flit that carries data besides the LM is skipped all the same, which costs at most one flit per width change. Credit-release LM flits still count, because no unit reports them, and they only come up under load.

The policy is held at its width while ``pwr_trn_hold`` is high (see SLEEP and OFF): the window restarts and stays empty, and neither a window nor the idle time, backlog or ``stby_due`` changes the width. A link that goes down still asks for x16.

``stby_due`` is how a narrowed transmitter returns to x16 before STANDBY. While ``trn_pwr_narrow`` is high, STANDBY waits at the end of its idle time instead of entering DRAIN, raises ``stby_due``, and enters only after cd_trn reports the full width and a further idle time has passed. Every wake from STANDBY therefore runs at x16.

Ports added for the width policy:

======================  ===  ===========================================================================
Port                    Dir  Use
======================  ===  ===========================================================================
``rtx_pwr_flit_sent``   in   data flit sent, ``rtx_reg_evt[0]``
``rtx_pwr_flit_acc``    in   data flit accepted in order, ``rtx_reg_evt[1]``
``pck_pwr_backlog``     in   slots waiting at cd_pck's inputs (9 bits)
``trn_pwr_narrow``      in   transmit narrower than trained, or a width change under way
``pwr_trn_width``       out  width the policy asks for (``CD_WIDTH_*``)
``pck_pwr_wlm``         in   ``pck_rtx_wlm``, beat 0 of the flit that opens with a width LM is offered
``rtx_pwr_new_ready``   in   ``rtx_pck_ready``, cd_rtx takes the offered beat
``rtx_pwr_lm_replay``   in   with ``rtx_pwr_flit_sent``, the flit sent is a replay of the width LM flit
``upk_pwr_wlm``         in   ``upk_trn_wlm_valid``, a width LM was accepted
======================  ===  ===========================================================================

Verification
------------

The unit testbench (``dv/unit/cd_pwr``) connects two cd_pwr back to back through a sideband model that carries one message at a time each way with a random delay of 100 to 300 ``aclk`` cycles after its first bit. The model can also hold a message back, first with its ready low as if other clients' frames were ahead of it, then after taking it as if an ACK and the quiet time were ahead, and it pulses ``sbd_pwr_req_start`` when a PWR_REQ goes on the wire. Each die has the reset and clock-gate structure of ``cd_top``, including the link reset that is released only once ``lnk_in_reset`` has come back to ``lclk``, a PHY model (P1 to P0 in a configurable wake time plus up to two cycles of lane skew, 120 and 240 cycles to relock from P2 and P3, PLL lock lost in P2 and P3), a link-state model in place of cd_trn (which also takes the link DOWN on DISABLE and sends the partner a LINK_DOWN that reaches its link-state model and its ``sbd_pwr_lost`` after the sideband delay) and a traffic model in which each request is staged, sent while the transmitter is on, received by the partner and held until the partner's ACK has been sent. The testbench checks that no die's link domain sleeps with work in flight either way, that every request completes, the Q-Channel sequence from the SoC side, STANDBY entry against the idle time, lane requests in STANDBY, the reported wake latency against its own count and against the 16-cycle target, and the reported power state against the state of the link domain. The STANDBY checks use STANDBY_EN delayed by two ``lclk`` cycles, as the synchronizer delivers it.

==============  ===================================================================================
Case            What it does
==============  ===================================================================================
standby         bursts of traffic with random idle times and PHY wake times, STANDBY_EN cleared
                for a while, a link-domain reset of one die under traffic
sleep, off      four round trips each, initiated by either die, with traffic before each
deny            partner with a stalled output port denies; own stalled port times out with no
                PWR_REQ sent; both dies ask at once; then a clean round trip
timeout         sideband slower than CD_PWR_TMR.QACCEPT, so the initiator aborts and the committed
                partner must reopen; then a clean round trip
work            traffic on both dies around random SLEEP and OFF requests
wake_remote     work arriving at the partner while asleep wakes the link through QACTIVE
wake_both       QREQn rising at the initiator within two ``aclk`` cycles of work at the partner
random          all of the above at random, with a link-domain reset of one die
qaccept_time    eight requests with QACCEPT at 1,100, each PWR_REQ held 300 to 1,500 cycles
                behind other frames and 200 to 384 cycles behind an ACK and the quiet time. The
                answer arrives about 970 cycles after the first bit (must be accepted) or after
                1,400 cycles (QDENY must rise QACCEPT to QACCEPT + 3 cycles after the first bit).
                The testbench predicts each outcome from the arrival time and requires both kinds
retrain         24 requests with RETRAIN written on either die 0 to 1,000 cycles after QREQn
                falls. A write on a committed die must end with both dies reporting SLEEP
                (``pwr_reg_pstate``) within QACCEPT cycles of the write, with the retrain left
                to the wake. A write on a die in the handshake that is still uncommitted four
                cycles later must end in a deny, after which the writer retrains once and both
                dies are up again. A write on a die still in ST_RUN, such as a partner that
                PWR_REQ has not reached, retrains at once. Either answer may follow, and an
                accept must come after exactly that one retrain. QACCEPT does not bound this
                accept, because a whole handshake runs after the retrain (1,050 cycles from the
                write on seed 4). The link-state model holds its own retrain while
                ``pwr_trn_hold`` is high and follows a partner that retrains, as cd_trn does
                with TRAIN_REQ
off_exit        four OFF round trips with a request held at a port through OFF, at the initiator
                or at the partner, presented before QREQn rises or within eight cycles after it.
                Neither die may open its ports while its link is down from the moment its link
                domain is unpowered until the link is ACTIVE. Then a reset of one link domain
                alone, after which that die's ports must be open in the first cycle, and five
                link resets of one ``lclk`` cycle at different phases of ``aclk``. Each must
                reach ``lnk_in_reset``, and the ports must again be open in the first cycle
sleep_disable   six SLEEP round trips with DISABLE written on the initiator or the partner,
                four while both sleep and two as the writer wakes. Both dies must reopen their
                ports within 4,000 ``aclk`` cycles of QACCEPTn rising, with the writer DOWN
lclk_stop       two SLEEP and two OFF round trips, initiated by either die. 3,000 cycles into
                the sleep the initiator's ``lclk`` is stopped, QACTIVE must still be low 400
                ``aclk`` cycles later, and one request is then presented at its port from the
                SoC's own clock. QACTIVE must rise within eight ``aclk`` cycles with ``lclk``
                stopped, after which the clock runs again, QREQn rises and the request completes
sleep_skew      SLEEP round trips with the PHY model entering P2 and P3 after 8 + 4 x (lane
                mod 4) cycles, so the lanes settle at different times. The monitor checks in
                every case that the link clock stops only once every lane has acknowledged P2
                or P3
wpol            a separate cd_pwr with a load model, a width model in place of cd_trn and a
                reference model of the policy in percent (see below)
wpol_idle_edge  the policy bench with idle gaps one cycle shorter than the idle time, which
                must keep x8, and one gap of exactly the idle time, which must return to x16,
                at idle times of 40, 8 and a random value
==============  ===================================================================================

The ``wpol`` case (``tb_cd_pwr_wpol.sv``) drives flit events at fixed rates and checks, in order: no change while WPOL_EN is clear, x8 at 20 percent, x4 at 8 percent carried by the receive side, no change at 15 percent while at x4 (hysteresis), x16 at 66 percent, no narrowing in busy windows without data or in idle time, x16 on backlog, no narrowing by short bursts between idle times, x4 for light bursts whose gaps are shorter than the idle time, a return to x16 after an idle time with STANDBY off, an idle link that stays at x16 for four windows after its return when the idle time is longer than the window, and a narrowed idle transmitter that returns to x16 before it enters STANDBY. Thirty rounds with random windows, thresholds and loads follow. Every width change the model starts also sends a width LM flit and receives one from the partner, with cd_pck's and cd_upk's timing, and the reference model never counts them (it counts received flits three cycles late, as cd_pwr does). A policy that counted the LM flits narrows the idle link after the return, against the model, on every seed. In every cycle the policy output must equal the reference model within the evaluation latency. Seeds 1 and 2 pass in ``make test TEST=cd_pwr.wpol``.

Two more cases use the same bench and reference model. ``wpol_replay`` narrows the link three times with an idle time of two windows and has the LM flit of each return replayed twice, 40 cycles apart, while the transmitter stays busy. The idle link must stay at x16 for four windows after every return. A policy that counted the replays narrows it to x4 after the first return. ``wpol_same_cycle`` places a load flit in the cycle of every LM mark, and two received load flits around every LM report, one counted in the cycle of the report and one accepted in it, through directed width changes and 20 random rounds. The load flits must count and the LM flits must not.

The bound checker (``cd_pwr_chk``) asserts that the policy asks for x16 while disabled and after ``stby_due``, and the Q-Channel rules (never accept and deny together, accept only with the link domain asleep, and the order of QREQn, QACCEPTn and QDENY that ``dv/formal/cd_pwr_qch.sby`` proves), that an unpowered link domain is held in reset with P3 requested, the order of the link-domain entry steps, the STANDBY rules above and the sideband handshake. It also asserts that the port block is high exactly while ``cd_pwr_qch`` is outside ST_RUN and that the hold equals it, that ``pwr_port_block`` is high at ``lclk`` while the lane requests come from the ``aclk`` P3 flop (through OFF and its exit), that the STANDBY, receive-width and DOWN reports at the synchronizer inputs are the registered decodes, and the two rules for the port valids while asleep given under Clock crossings. It covers accept, deny, OFF, QACTIVE while asleep and each message sent. The unit testbench exercises the cd_trn changes for SLEEP only through its link-state model. The top-level Q-Channel, wake and reset tests run cd_pwr with the real cd_trn and cd_lan.
