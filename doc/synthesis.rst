Cordierite-D2D synthesis and layout
===================================

We synthesize every unit on its own, and the whole ``cd_top``, with OpenROAD-flow-scripts on the ASAP7 PDK, and we time each netlist with OpenSTA at the slow corner (WC). One flow configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve every block. ``syn/flow.sh`` expands the block's ``.f`` lists, runs the flow in the build folder and then runs OpenSTA on the synthesized netlist. The layout target runs the same block on through placement, clock tree and routing, and then checks routing, router DRC and slack at both corners.

Running the flow
----------------

``FLOW_HOME`` must point at the ``flow`` folder of OpenROAD-flow-scripts, with ``yosys`` (with ``read_slang``), ``openroad`` and ``sta`` on the path. A missing tool, a flow error or a timing run that prints no result fails the target.

===========================  =======================================================================
Command                      What it does
===========================  =======================================================================
``make synth``               synthesizes ``cd_top`` and times it (``build/synth``)
``make synth UNIT=cd_pck``   the same for one unit, with ``rtl/cd_pck/cd_pck.f`` and the wrappers
``make pnr UNIT=cd_pwr``     synthesis, timing, then layout of one unit and its checks (``build/pnr``)
``make pnr``                 layout of every unit in turn
===========================  =======================================================================

The timing report prints the worst setup slack, then for each clock, and for the clock gating checks, its worst slack, the number of failing endpoints, the five worst failing paths (startpoint, endpoint, slack) and the worst path in full. For example::

   worst setup slack 243.0 ps

   clock lclk: worst setup slack 243.0 ps, 0 failing endpoints

The layout check prints the number of unrouted nets, the router DRC count and the setup and hold slack at WC and BC, and it ends in ``PASS pnr <unit>`` or ``FAIL pnr <unit>`` with the reasons.

Flow settings
-------------

==========================  ============================  ==============================================================
Setting                     Value                         Reason
==========================  ============================  ==============================================================
``SYNTH_HDL_FRONTEND``      ``slang``                     the same frontend that lint and elaboration use
``SYNTH_ARGS``              ``-noabc``                    mapping is left to the flow's own ABC run with the liberty
``ABC_CLOCK_PERIOD_IN_PS``  2083                          ABC maps for the link clock
``SYNTH_HIERARCHICAL``      1 for ``cd_top`` only         ABC maps one unit at a time (28 minutes for cd_upk when flat)
``VERILOG_DEFINES``         ``CD_SYNTH_MACROS``           from ``cd_common_macros.f``, tiles RAMs over 4,096 bits and
                                                          places the library clock gate
``ADDITIONAL_LEFS/LIBS``    three ``fakeregfile`` macros  the tiles of ``cd_ram_1r1w``
``CORNER``, ``CORNERS``     WC, then WC and BC            setup at the slow corner, hold at the fast corner too
``ADDER_MAP_FILE``          empty                         adders take the default Yosys mapping
``MACRO_PLACE_HALO``        2 2 (um)                      the macros are small register files
``GDS_ALLOW_EMPTY``         ``fake.*``                    the fake macros have no layout
``CORE_UTILIZATION``        40 percent                    room for the wide 512-bit datapaths to route
==========================  ============================  ==============================================================

The flow refuses any memory over 4,096 bits. ``cd_ram_1r1w`` maps such arrays to ``fakeregfile_32x46``, ``fakeregfile_64x64`` or ``fakeregfile_128x64`` tiles when ``CD_SYNTH_MACROS`` is defined, so the macros' own simulation models are never synthesized (the flow treats every cell of ``ADDITIONAL_LIBS`` as a black box). For example, the 192 x 512 receive buffer of cd_upk becomes three rows of eight ``fakeregfile_64x64`` tiles.

Constraints
-----------

ASAP7 times are in picoseconds. The SDC looks for the clock ports of the block it is given, so it fits ``cd_top`` and every unit.

==========  ======  ====================================================================
Clock       Period  Port
==========  ======  ====================================================================
``lclk``    2083    ``lclk``, 480 MHz
``aclk``    10000   ``aclk``, 100 MHz
``tclk``    2083    cd_lan on its own only: its transmit clock, synchronous to ``lclk``
==========  ======  ====================================================================

In ``cd_top`` the gated clocks ``lclk_core`` and ``lclk_tx`` are ``lclk`` through the clock gates, so they need no clock of their own.

=====================  =======  =======  ======================================================
Port delay             lclk     aclk     Meaning
=====================  =======  =======  ======================================================
input, maximum         625      3000     logic outside takes 30 percent of the period
input, minimum         50       50       a neighbour's clock-to-output time
output, maximum        625      3000     logic outside takes 30 percent of the period
output, minimum        -20      -20      outputs hold 20 ps for the receiving flop
=====================  =======  =======  ======================================================

Every data port gets all of these delays against both clocks. The clocks are declared asynchronous, so a path from a port only counts against the clock of the logic it reaches, and no table of port domains is needed. A combinational path from an input to an output is timed against both clocks, which is pessimistic for the few such paths of the auxiliary domain. Data inputs are driven by a ``BUFx2_ASAP7_75t_R`` and outputs carry 4 fF. Reset inputs get no driving cell, because they come from a buffered reset tree.

The timing exceptions are these:

* ``lclk`` and ``aclk`` are asynchronous clock groups, because every crossing goes through ``cd_sync``, ``cd_async_fifo`` or the handshakes built on them in cd_sbd, cd_pwr and cd_reg. The Gray-coded pointers of ``cd_async_fifo`` get no maximum delay, so the skew between their bits is not checked.
* The timing of a synthesized netlist ignores paths from the reset ports, cuts the outputs of every ``cd_rst_sync`` out of the timing graph and turns off recovery and removal checks. Reset nets are unbuffered before placement, so we time data pins only. A reset synchronizer drives about 9,500 pins of ``cd_top`` through one cell, and without the cut the slew of that net spills into every data path through a gate that also sees the reset. Layout times the resets.

No clock uncertainty is applied, so the slack in the tables has to cover clock jitter.

Synthesis results
-----------------

Each unit was run with ``make synth UNIT=<unit>`` on its own and ``cd_top`` with ``make synth``, which takes about an hour. Area is the standard cells plus the macros, from the liberty files. The worst slack is setup at WC with ideal clocks, under the port delays above.

========  =======  ==========  =======================  ===========  ============================================================
Unit      Cells    Area (um2)  Macros                   Slack (ps)   Critical path (stages of cells)
========  =======  ==========  =======================  ===========  ============================================================
cd_axs    125,168  19,516      12 32x46, 8 64x64        477          ``trn_link_up`` to ``u_wr.u_stage.seg_side_acc`` (14)
cd_axm    31,265   6,186       8 64x64                  223          ``upk_axm_wr_data`` to ``u_wr.u_awq.fifo_full`` (24)
cd_stm    89,224   15,106      12 32x46, 8 64x64        201          ``s_axis_tid`` to ``s_axis_tready`` (16)
cd_pck    44,050   5,049       none                     -75          ``axs_pck_rd_len`` through the credit fit, the round robin
                                                                     and the winner's length to ``pck_crd_use_slots`` (19)
cd_upk    210,405  31,314      24 64x64                 -608         ``rtx_upk_data`` through the slot walk and the B slot select
                                                                     to the B queue RAM ``u_bq.g_bank[1].u_ram`` (45)
cd_crd    4,882    607         none                     243          ``cfg_pool_cap`` to ``crd_rtx_reclaim`` (26)
cd_rtx    41,774   8,646       8 128x64                 229          ``u_tx.tx_acked`` to ``u_tx.tx_seq_s1`` (26)
cd_lan    68,183   8,545       none                     -10          ``u_rx.ds_skew`` through a minimum over 16 lanes in series
                                                                     to ``u_rx.ds_skew_min`` (43)
cd_trn    7,770    887         none                     846          ``sbd_trn_msg`` to ``map_tx`` (14)
cd_sbd    5,271    786         none                     601          ``pwr_sbd_valid`` to ``sbd_pwr_ready`` (5)
cd_pwr    3,913    544         none                     666          ``stm_pwr_idle`` to ``u_wpol.wpol_x4_sum`` (12)
cd_reg    13,602   2,078       none                     222          ``psel`` to ``prdata`` (12)
cd_top    661,254  101,502     24 32x46, 48 64x64,      -525         ``u_upk.u_prs.prs_stg_fill`` through the row allocation of
                               8 128x64                              ``u_upk.u_buf`` to ``u_upk.u_buf.buf_next_q`` (48)
========  =======  ==========  =======================  ===========  ============================================================

Three units miss 480 MHz and must be fixed in their RTL:

* cd_upk decodes the four slots of a payload beat and walks them in order, then writes B slots into the B queue, places each class's slots in its staging row and ranks the full rows into the write queue, all in the cycle in which cd_rtx presents the beat. The logic alone takes about 2,050 ps, and 9,582 endpoints fail under the port delays (the B queue RAM, the write queue and the staging rows).
* cd_pck charges the credits of the winning message in the cycle it wins. The length of each source is compared with ``crd_pck_avail``, the round robin picks a winner and the winner's length leaves on ``pck_crd_use_slots`` without a register, and the source ``*_ready`` outputs follow the same path.
* cd_lan finds the smallest lane skew with a chain of 16 compare and select steps in one cycle.

In ``cd_top`` 7,035 endpoints fail. Because the units stay separate modules, no logic is restructured across their ports, and a few paths that pass in a flat unit fail here:

* ``u_upk.u_prs.prs_stg_fill`` through the row allocation and free list of ``u_upk.u_buf`` to ``buf_next_q``, the receive buffer address and ``buf_head_q`` (-525 ps, about 1,770 endpoints).
* The read data of the cd_rtx receive staging RAM (``u_rtx.u_rx.u_stage_ram``) through the cd_upk slot walk into the B queue (-352 ps, about 5,260 endpoints). This is the cd_upk unit path with cd_rtx's register in front of it.
* The cd_lan skew minimum (-84 ps).
* The clock gating checks of ``u_cg_core`` and ``u_cg_tx`` (-32 ps). In this run ``cd_clk_gate`` was still a latch and an AND gate, which OpenSTA times as a latch that borrows its whole low phase, so the enable reached the AND gate 32 ps after the rising edge. The gate is now the library ICG (see Clock gates below), and ``cd_top`` has not been synthesized again since.

Clock gates
-----------

Under ``CD_SYNTH_MACROS`` ``cd_clk_gate`` is an explicit instance of ``ICGx1_ASAP7_75t_R``, with ``test_en`` on the cell's SE pin. The behavioural latch and AND gate remain for simulation. We place the cell by hand because the platform puts ``ICG*`` on its don't-use list, which only keeps the mapper from choosing it. Left to the mapper, the latch and AND gate are timed as a transparent latch that may borrow the whole low phase, and the gating check at the AND gate then fails. The ICG's enable is checked like a flop's data input instead, against the next rising edge less the cell's setup time.

A small synthesis run of one ``cd_clk_gate`` between two flops on ``lclk`` maps the gate to ``ICGx1_ASAP7_75t_R``. OpenSTA then gives a setup check at the ICG's ENA pin with 1,919.6 ps of slack (60.1 ps library setup) and no gating check on the AND gate.

Layout
------

cd_pwr, the smallest unit (3,913 cells), was placed and routed with ``make pnr UNIT=cd_pwr``. No other block has been placed and routed. ``cd_top`` is far above 40,000 cells, so its layout is to be run unit by unit.

===========================  =============================
Check                        cd_pwr
===========================  =============================
unrouted nets                0
router DRC violations        0
setup slack, WC              1,135.5 ps
hold slack, WC               8.4 ps
setup slack, BC              1,306.3 ps
hold slack, BC               24.4 ps
cell area                    614 um2 at 45 percent utilization
run time                     18 minutes on two threads
===========================  =============================

The slack after routing comes from OpenSTA with propagated clocks and the parasitics that OpenRCX extracted from the routed design (``6_final.spef``). No sign-off DRC deck or LVS is run. The checks are the router's own and KLayout's check that every LEF cell has a layout.
