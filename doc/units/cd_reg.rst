cd_reg: registers
=================

cd_reg is the APB4 register block of the adapter. The registers themselves, the error status and the residency counters live on ``aclk``. Everything the link domain needs is copied to it, and everything it reports is copied back, through toggle handshakes, so no multi-bit value is ever sampled while it changes. The event counters live on ``lclk`` next to the pulses they count and are read through a request and acknowledge crossing. The block also runs remote register access over the sideband, in both directions.

The unit has three parts: the aclk register file and APB port (``cd_reg``), the link-domain half (``cd_reg_link``) and the crossing used four times (``cd_reg_xfer``).

APB port
--------

Every register answers in the first access cycle (PREADY high with PENABLE), except the counters kept on ``lclk`` (CD_TX_MSG0 to CD_TIMEOUTS, CD_LANE_ERR0..17, CD_WAKE_*, CD_WAKES and CD_FEC_*), which take about five ``aclk`` wait states for the crossing. PREADY is low while ``arst_n`` is low, and an access in the first cycle after reset completes normally.

Rules the map leaves open were decided as follows.

===========================================  ===========================================================
Access                                       Result
===========================================  ===========================================================
address not in the map, or not word aligned  PSLVERR, read data zero, nothing written
write to a read-only register or counter     ignored, no PSLVERR
read of CD_LINK_CTRL                         zero
write to CD_LINK_CTRL with PSTRB[0] set      TRAIN and RETRAIN pulse when their bit is 1, and DISABLE
                                             takes the value of bit 2, so writing TRAIN also clears it
write to CD_RMT_CTRL or CD_RMT_WDATA         ignored while BUSY
bits outside the fields of a register        read zero, writes ignored
===========================================  ===========================================================

Configuration crossing
----------------------

The link-domain fields (CD_LINK_CFG, CD_CRD_ALLOC0/1, CD_WRR, CD_RTX_CFG, CD_CRD_CFG, CD_PWR_CFG.IDLE, CD_WPOL_CFG, CD_WPOL_THR, DISABLE and toggles for TRAIN and RETRAIN) form one 202-bit bundle. Any write to one of these registers marks the bundle dirty, and when no transfer is in flight the whole bundle is captured in a holding register and a request toggle flips. The link side sees the toggle through ``cd_sync``, copies the holding register and answers with its own toggle. A transfer takes about two ``aclk`` and three ``lclk`` cycles, and writes that arrive meanwhile go in the next one. Because TRAIN and RETRAIN travel in the same bundle, a TRAIN pulse always finds the configuration written before it. ``cfg_retrain`` is a single ``lclk`` pulse made from its toggle. ``cfg_train`` and ``cfg_disable`` are made as described next.

Control pulses into the core clock
----------------------------------

cd_trn runs on ``lclk_core``, which cd_pwr gates in SLEEP, and acts on the rising edge of ``cfg_train`` and ``cfg_disable``. A one-cycle pulse on ``lclk`` would be missed while the gate is closed, so ``cd_reg_link`` holds TRAIN and DISABLE until cd_trn has sampled them. It gets the gate's enable as ``pwr_reg_clk_en`` (``pwr_core_clk_en`` or the scan enable in cd_top). The gate's latch passes an ``lclk`` edge exactly when the enable is high at that edge, so a pulse that is high at such an edge has been taken and drops after it.

cd_trn sees an edge only if it sampled a low before, and it keeps its last sample while the gate is closed. Suppose the gate closes right after cd_trn took a TRAIN and another TRAIN is written in SLEEP. cd_trn still holds the 1 from the first, so the second must stay low for one open edge before it rises. We keep a copy of cd_trn's last sample (updated only at open edges) for each signal and present a new pulse only while that copy is low. Every TRAIN or DISABLE written is therefore seen by cd_trn exactly once, and TRAINs written within one SLEEP count as one.

The writes also keep their order. A DISABLE drops a TRAIN that cd_trn has not yet taken, as it would undo that TRAIN anyway, and this includes a TRAIN written together with it. A TRAIN written after a DISABLE waits until the DISABLE has been taken, so DISABLE then TRAIN in one SLEEP reaches cd_trn as a link loss followed by a new training. Once its edge is taken, ``cfg_disable`` follows the DISABLE bit again. After a reset of the link domain alone it therefore gives cd_trn the edge again while the bit is set.

The hold flops and the copies are reset with the link domain, as cd_trn is, so they always agree with cd_trn's detectors. A TRAIN or DISABLE that meets a reset of the link domain is lost with the training state it would have changed. RETRAIN is not held, because a RETRAIN written in SLEEP is served by the retrain that ends every SLEEP (interface specification, Power states). cd_pwr takes ``cfg_retrain`` on the ungated ``lclk``.

CD_LINK_CFG.FEC_EN leaves the block as ``reg_trn_fec_en`` for cd_trn and LT_THRESH as ``cfg_lt_thresh`` for cd_lan, both on ``lclk`` like the other link fields. They sit at the bottom of the bundle, below CD_WPOL_THR.

The auxiliary fields (``cfg_qstate``, ``cfg_standby_en``, ``cfg_qaccept_to``, ``cfg_qactive_idle``) come straight from the registers on ``aclk``.

Status and errors
-----------------

The link side captures the link status (state, widths, good lanes, receive map, reversal, FEC mode from ``trn_fec_on``) together with the error pulses gathered since the last capture, and sends them back continuously, one transfer every four or five ``aclk`` cycles. Error pulses between two captures are ORed, so none is lost. While ``lnk_in_reset`` is high the status reads zero and errors from the link domain are ignored. CD_LINK_STS.PSTATE and SB_UP come from ``aclk`` and are always live.

=============  =========================================================================
CD_ERR_STS     Set by
=============  =========================================================================
CRC            ``rtx_reg_evt[2]``
RETRAIN        ``trn_reg_retrain``
LINK_DOWN      the link state leaving ACTIVE for anything but RETRAIN or SLEEP, or the
               link domain going into reset while the last status was ACTIVE
PROTO          ``upk_reg_proto_err``
SB             ``sbd_reg_err``
CUT_PKT        ``stm_reg_cut``
SLVERR         ``axs_reg_slverr``
LANE           any bit of ``lan_reg_lane_err``
=============  =========================================================================

A new error wins over a W1C clear of the same bit in the same cycle. CD_ERR_LOG is written when errors arrive while CD_ERR_STS is clear, and holds the lowest bit number among the errors that arrive together. ``irq`` is registered, one cycle after CD_ERR_STS and CD_IRQ_EN.

Counters
--------

The link side keeps 36 event counters, the three wake figures and the two FEC counters. The link half is reset from ``arst_n`` through its own ``cd_rst_sync``, so the counters keep their values through a reset of the link domain alone, as the registers do. A counter read needs ``lclk`` running.

========================  ==========================================================
Counter                   Counts
========================  ==========================================================
CD_TX_MSG0..4             ``pck_reg_tx_msg[c]``
CD_RX_MSG0..4             ``upk_reg_rx_msg[c]``
CD_TX_FLITS               ``rtx_reg_evt[0]``
CD_RX_FLITS               ``rtx_reg_evt[1]``
CD_CRC_ERRS               ``rtx_reg_evt[2]``
CD_NAKS_TX                ``rtx_reg_evt[3]``
CD_NAKS_RX                ``rtx_reg_evt[4]``
CD_REPLAYS                ``rtx_reg_evt[5]``
CD_RETRAINS               ``trn_reg_retrain``
CD_TIMEOUTS               ``rtx_reg_evt[6]``
CD_LANE_ERR0..17          ``lan_reg_lane_err[l]``
CD_WAKES                  ``pwr_reg_wake_valid``
CD_WAKE_LAST, _MAX        ``pwr_reg_wake_lat`` at the pulse, and the largest so far
CD_FEC_CORR               adds ``fec_reg_corrected`` (0 to 15) at each ``fec_reg_end``
CD_FEC_UNCORR             ``fec_reg_end`` with ``fec_reg_uncorr``
CD_RES0..3                ``aclk`` cycles with ``pwr_reg_pstate`` equal to 0 to 3
========================  ==========================================================

Every event input is a one-cycle pulse on ``lclk``, and ``pwr_reg_wake_*`` and ``fec_reg_*`` belong to ``lclk`` as well. ``fec_reg_corrected`` and ``fec_reg_uncorr`` are ignored without ``fec_reg_end``. A read sends the counter index across, the link side registers the counter and sends the value back. One read is in flight at a time, shared by APB and remote accesses.

Link-domain reset
-----------------

The units that drive the event and status inputs are reset by the link domain reset, and that reset is asserted as soon as ``lrst_n`` falls, between ``lclk`` edges, because their ports must close at once. The link half of cd_reg (apart from the hold of TRAIN and DISABLE) is not in that reset, so it would otherwise sample inputs that can change at any moment. A counter taking its enable in that moment could end up at neither its old value nor its old value plus one, and the status crossing could capture half old and half new fields. We therefore treat every input from the link units as an asynchronous signal. All of them (169 bits with the 18 lanes of cd_top) pass one two-flop ``cd_sync`` on ``lclk`` before anything uses them, so each bit reaches the counters and the status crossing as a settled 0 or 1.

A bit that is settled can still belong to a multi-bit value that is only half cleared. ``cd_reg_link`` therefore also synchronizes the link reset itself (``lrst_n`` of cd_reg) into a link-running flag, which falls with the same two-flop delay as the inputs. While it is low, the wake figures and FEC counts are not taken, and the last link state is held at DOWN so that LINK_DOWN is not raised on the ``lclk`` side. The ``aclk`` side already raises LINK_DOWN when the link domain enters reset from ACTIVE. Single-bit events need no mask: an event in the cycle the reset arrives is counted once or not at all.

All counts therefore move two ``lclk`` cycles after their event, and the status arrives two cycles later than the link units show it. A counter read takes about five ``aclk`` cycles anyway, so nothing else changes. ``arst_n`` resets both sides and stays asynchronous throughout, so the gate-level run still starts every flop from a known value.

Remote access
-------------

Writing CD_RMT_CTRL with GO set sends REG_RD, or REG_WR with CD_RMT_WDATA when WRITE is set, to cd_sbd. GO reads as BUSY until the partner's REG_RESP arrives, which fills CD_RMT_RDATA and ERR. A REG_RESP that arrives while not BUSY is dropped.

A RESET from the partner ends an access whose request has already reached the partner, because the partner lost it with its reset and will never answer. cd_sbd passes the RESET on as the one-cycle pulse ``sbd_reg_lost`` only when none of our register requests is waiting in the sideband, since such a request is sent again under the new numbering and completes normally. When the pulse arrives while BUSY and our request has left cd_reg, GO clears and ERR is set, and CD_RMT_RDATA keeps its value. A request that is still waiting in cd_reg is not affected and goes out as usual. So for a remote write of 0x044 the partner takes the REG_WR and ACKs it, is reset, and sends RESET, after which CD_RMT_CTRL reads 0x40010044 and the next GO is taken.

A REG_RD or REG_WR from the partner waits in a one-entry slot and is executed through the same decode as APB, in a cycle without an APB access phase, with all four strobes. It is answered with REG_RESP, carrying the read data (zero for a write) and the error bit for an address outside the map. A further request is not taken from cd_sbd until the slot is free, and cd_sbd then holds the frame unacknowledged, so the partner retries it. Answers to the partner go ahead of our own request.

A RESET from the partner also voids its request to us. The partner has forgotten it, and an answer arriving later would complete whatever access it started since. cd_sbd raises ``sbd_reg_flush`` in the cycle the RESET arrives. On that edge cd_reg empties the slot (also when the request was taken in that cycle), drops a prepared answer, and clears the message register if it holds a REG_RESP. A request that executes in the cycle of the flush counts as carried out before the RESET, so it takes effect and only its answer is lost. We accept this so that the flush, which comes through the CRC compare of the sideband receiver, stays off the register write enables. Our own request waiting behind the answer goes out once as usual. A counter read already issued for the dropped request still completes in the link domain, because the crossing cannot be cancelled, and its value is discarded, since the answer is only built while ``reg_rmt_in_wait`` is set. A later counter read waits for it as for any other.

Verification
------------

The unit testbench (``dv/unit/cd_reg``, case ``regs``) builds the register table from the interface specification and checks: every reset value, PSLVERR and zero data on 21 unmapped or unaligned addresses, 60 random writes with random strobes against a model, the configuration outputs on ``lclk`` and ``aclk`` against that model, TRAIN, RETRAIN and DISABLE, every counter after 1,000 to 3,000 cycles of random event pulses counted by the testbench, W1C with and without the byte strobe, CD_ERR_LOG and ``irq``, the status registers, remote access both ways, and a reset of each domain alone with an access in the first cycle after it. The residency counters are checked against a window, because the read itself takes cycles.

A second case, ``link_down``, keeps the link domain out of reset and moves the link state from ACTIVE to RETRAIN, SLEEP, DOWN, TRAIN and WAIT_PLL in turn. CD_ERR_STS must read 0x04 with CD_ERR_LOG 2 after the last three and zero after the first two, because only a retrain or SLEEP leaves ACTIVE without a link loss. In the ``regs`` case LINK_DOWN is only raised by a reset of the link domain, which sets the bit on the ``aclk`` side as well.

The ``partner_reset`` case ends a remote read and a remote write with ``sbd_reg_lost`` after the testbench has taken each request, and requires CD_RMT_CTRL to read 0x40000123 and 0x40010044, CD_RMT_RDATA to stay at zero, and the next access to complete with its data and ERR clear. It then pulses ``sbd_reg_lost`` while a request still waits in cd_reg, which must be sent and complete normally, and once with no access in flight, which must change nothing.

The ``partner_flush`` case pulses ``sbd_reg_flush`` while the answer to a partner's read waits for cd_sbd, while it waits behind our own request, and while our own request waits behind it, and each time no answer may leave in the next 100 cycles while our request must go out exactly once. It does the same four times for a remote counter read caught 0 to 12 cycles after it was taken, after which a read of CD_ID must be answered with its own value and an APB read of CD_WAKES must complete. A REG_WR to CD_IRQ_EN taken in the cycle of the flush must not be executed or answered, and the next one must be. The case then flushes 0 to 3 cycles after a REG_RD of CD_ID is taken, which catches the request in the slot, the answer as it is built and the answer in the message register, and no answer may leave. Last, a REG_WR to CD_IRQ_EN that executes in the cycle of the flush must be written and not answered. The bound checker counts the answers owed to the partner since its last RESET and asserts that no REG_RESP is handed to cd_sbd without one, and ``dv/formal/cd_reg.sby`` proves the same for any sequence of inputs (doc/formal.rst).

The ``gated_ctrl`` case puts a ``cd_clk_gate`` and a model of cd_trn's edge detectors behind ``pwr_reg_clk_en`` and counts the TRAIN and DISABLE edges the model takes. A TRAIN written with the enable low must not be taken while it stays low, ``cfg_train`` must stay high, and it must be taken exactly once after the enable returns. The case then closes the gate at the edge after a TRAIN was taken and writes another, which must also be taken once. DISABLE then TRAIN in one stop must give both, with the TRAIN at a later core edge, while TRAIN then DISABLE must give the DISABLE alone, also when DISABLE was already set and seen. Thirty TRAIN writes with the enable switched at random must give thirty edges, and a TRAIN held when the link domain is reset must give none. The bound checker asserts that a TRAIN is held while the enable is low, is taken as a rising edge and drops after it, that no TRAIN is offered while a DISABLE waits, and the same hold and edge for DISABLE.

The ``fec`` case covers the FEC fields. FEC_EN and LT_THRESH must reach ``reg_trn_fec_en`` and ``cfg_lt_thresh`` with their reset values 0 and 2, and after writes through single byte strobes, and bit 7 between them must stay zero. CD_LINK_STS.FEC must follow ``trn_fec_on`` both ways. Both FEC counters are then driven by windows with known counts, including windows with ``fec_reg_end`` low that must not count. They are loaded a few counts short of the wrap through the hierarchy, because 2^32 windows do not fit in a unit test, and must read 7 and 1 after it. 200 random windows follow, and a write must leave both counters unchanged. The counters must keep their values through a link-domain reset and return to zero after an auxiliary reset. The ``regs`` case also drives random FEC windows among its other event pulses.
