cd_pwr: power controller
========================

cd_pwr owns the clock enables of the link domain, the power request of every lane and the Q-Channel. This version has two power states, ACTIVE and transmit STANDBY. SLEEP, OFF and the width policy are not built yet, so the Q-Channel denies every request.

The unit has three parts besides its top level: the lane power requests (``cd_pwr_lane``) and transmit STANDBY (``cd_pwr_stby``), both on the free-running ``lclk``, and the Q-Channel responder (``cd_pwr_qch``) on ``aclk``.

Lanes
-----

Every lane in ``trn_pwr_lane_en`` is asked for P0 and every other lane for P1, except that all lanes go to P1 while the transmitter is in STANDBY. ``pwr_trn_lanes_up`` is high when every enabled lane acknowledges P0 with its PLL locked, and at least one lane is enabled. Requests and the lanes-up report are registered, so ``pwr_trn_lanes_up`` follows the PHY two ``lclk`` cycles later. After ``lrst_n`` every lane is requested in P1.

Lanes above the current width are not put in P1 by cd_pwr, because it does not see the width. cd_trn decides which lanes are enabled.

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

The die counts as idle in a cycle when ``trn_link_up`` and ``cfg_standby_en`` are high, every unit reports idle (``axs_pwr_idle`` to ``rtx_pwr_idle``) and ``rtx_pwr_tx_busy`` is low. Anything else is a wake cause, which covers new data, NAKs, duplicates, owed ACKs and credits (all reported through ``rtx_pwr_tx_busy``), a link that leaves ACTIVE and STANDBY_EN being cleared. The idle time is ``cfg_idle_timer`` cycles (CD_PWR_CFG.IDLE), with a floor of 8, because at x4 the last beat taken by cd_lan needs four cycles to leave. DRAIN keeps the clock and lanes on for a few more cycles for the same reason.

``pwr_rtx_tx_on`` is high out of reset and in every state but STANDBY, including training, because cd_lan sends SYNC only while it is high. Its rise at the end of a wake makes cd_lan send SYNC on every active lane before the next flit.

Each wake reports on ``pwr_reg_wake_valid`` and ``pwr_reg_wake_lat`` (both ``lclk``) the cycles from the first cycle of the wake cause to the rise of ``pwr_rtx_tx_on``, less the cycles in which the PHY had been asked for P0 and had not yet acknowledged every enabled lane. With the PHY answering in a fixed time, the figure is 3 cycles: one to see the cause, one to register the lane requests and one to turn the transmitter on. The SYNC word and the first flit come after it.

``pwr_reg_pstate`` reads STANDBY on ``aclk`` (through a ``cd_sync``) in every state but ON, and ACTIVE otherwise.

Q-Channel
---------

QREQn passes through a two-flop ``cd_sync`` (reset value high). Every request is denied: QDENY rises two to three ``aclk`` cycles after QREQn falls, with QACCEPTn held high, and falls again after QREQn rises. QACTIVE stays low. The adapter leaves reset in the Q_RUN state, so QREQn must be high when ``arst_n`` is released, as the Q-Channel protocol requires.

A PWR_REQ from the partner is answered with PWR_DENY for the same target state, so the partner's own Q-Channel request is denied at once rather than after its ``CD_PWR_TMR.QACCEPT`` timeout. Other power messages from the partner are taken and ignored.

Other outputs
-------------

=====================  ==========================================
Output                 Value
=====================  ==========================================
``pwr_core_clk_en``    high, including during reset
``pwr_port_block``     low
``pwr_lnk_hold``       low
``link_pwr_en``        high
=====================  ==========================================

Not built
---------

SLEEP and OFF (the Q-Channel handshake, PWR_REQ and PWR_ACCEPT, QACTIVE, the core clock gate, ``pwr_lnk_hold``, ``link_pwr_en`` and ``pwr_port_block``) and the width policy are not built. ``cfg_qstate``, ``cfg_qaccept_to``, ``cfg_qactive_idle``, ``cfg_wpol_en``, ``cfg_wpol_window`` and ``cfg_wpol_thr`` are connected and not read.

Verification
------------

No unit testbench for cd_pwr is in the repository. Its bound checker (``cd_pwr_chk``) asserts that the transmitter runs only with its clock and lanes on, goes off only after an idle cycle, comes back only with every enabled lane in P0, that lane requests stay at P0 or P1, the deny-only Q-Channel and the sideband handshake. A scratch testbench with a PHY model that takes 20 cycles from P1 to P0 saw 26 wakes, each reported as 3 cycles, with no assertion firing.
