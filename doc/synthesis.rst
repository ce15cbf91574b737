Cordierite-D2D synthesis and layout
===================================

We synthesize every unit on its own, and the whole ``cd_top``, with OpenROAD-flow-scripts on the ASAP7 PDK, and we time each netlist with OpenSTA at the slow corner (WC). One flow configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve every block. ``syn/flow.sh`` expands the block's ``.f`` lists, runs the flow in the build folder and then runs OpenSTA on the synthesized netlist. The layout target runs the same block on through placement, clock tree and routing, and then checks routing, router DRC and slack at both corners.

Running the flow
----------------

``FLOW_HOME`` must point at the ``flow`` folder of OpenROAD-flow-scripts, with ``yosys`` (with ``read_slang``), ``openroad`` and ``sta`` on the path. A missing tool, a flow error or a timing run that prints no result fails the target.

=====================================================  =========================================================================
Command                                                What it does
=====================================================  =========================================================================
``make synth``                                         synthesizes ``cd_top`` and times it (``build/synth``)
``make synth UNIT=cd_pck``                             the same for one unit, with ``rtl/cd_pck/cd_pck.f`` and the wrappers
``make synth UNIT=cd_upk SUB=cd_upk_prs``              the same for one sub-block of a unit, from the unit's file list
``make pnr UNIT=cd_pwr``                               synthesis, timing, then layout of one unit and its checks (``build/pnr``)
``make pnr UNIT=cd_upk SUB=cd_upk_bq``                 the same for one sub-block
``make pnr UNIT=cd_upk SUB=cd_upk_bq STOP=floorplan``  synthesis, timing and the floorplan only
``make pnr``                                           layout of every unit in turn
``make routed UNIT=cd_rtx``                            timing of a unit from the routed sub-blocks in ``build/pnr``
``make routed UNIT=cd_rtx SPEF=0``                     the same from the synthesized sub-blocks, without parasitics
=====================================================  =========================================================================

The timing report prints the worst setup slack, then for each clock, for the clock gating checks and, in a unit with both clocks, for the clock crossings, its worst slack, the number of failing endpoints, the five worst failing paths (startpoint, endpoint, slack) and the worst path in full. For example::

   worst setup slack 649.5 ps

   clock lclk: worst setup slack 649.5 ps, 0 failing endpoints

The layout check prints the number of routed and unrouted nets and the router DRC count. Then, for WC and for BC, it prints the worst setup and the worst hold slack of the data checks, each with its endpoint, and on lines of their own the worst recovery and removal slack of the asynchronous resets. Data checks are every check other than recovery and removal: register setup and hold, output ports and the clock crossing bound. The check looks at the worst path of every path group, sorted by slack, because OpenSTA returns the asynchronous group first and its first path is a recovery check, not the worst setup path. Any negative slack fails the block, and so does a corner with no constrained data path. The check ends in ``PASS pnr <unit>`` or ``FAIL pnr <unit>`` with the reasons. For cd_crd it prints, among its other lines::

   WC setup slack 84.1 ps at crd_rtx_reclaim$_DFF_PN0_/D
   WC recovery slack 1113.6 ps at crd_tx_grant[32]$_DFF_PN0_/RESETN
   PASS pnr cd_crd

Results go to ``build/synth`` or ``build/pnr`` under ``results/asap7/<block>/base``, where the block is the unit or the sub-block name. A floorplan run prints the die and the design area and ends in ``PASS floorplan <block>``. It always starts the floorplan afresh, because the flow does not notice a changed setting in ``config.mk``.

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
``MACRO_PLACE_HALO``        2 2 (um), 6 6 for cd_axm      the macros are small register files, but each slot RAM tile
                                                          of cd_axm has about 150 M4 pins on one 16.8 um edge, and
                                                          their wires need room to turn onto M5
``GDS_ALLOW_EMPTY``         ``fake.*``                    the fake macros have no layout
``CORE_UTILIZATION``        40 percent, 25 for cd_axm     room for the wide 512-bit datapaths to route, and for the six
                            and cd_upk_bq, 30 for         RAM tiles of cd_upk_bq with their halos in two rows of three,
                            cd_upk_buf, 35 for            wider gaps between the cd_upk_buf tiles (see Layout), and the
                            ``cd_stm_tx`` and             tile columns of cd_stm
                            ``cd_stm_raw``
``PLACE_DENSITY``           0.60, 0.45 for cd_axm         spreads the cd_axm builder logic around its slot RAMs
``CTS_ARGS``                the flow's two options, and   a tile clock pin of cd_axs_wr lies so deep among the tile
                            ``-dont_use_dummy_load`` for  halos that its dummy load found no site (see Layout)
                            cd_axs_wr
``HOLD_SLACK_MARGIN``       0, 20 ps for ``cd_axs_wr``    hold repair runs on estimated wires, and the routed wires
                            and ``cd_stm_raw``            speed the register clocks and write data more than the
                                                          clock of a RAM tile (see Layout)
``MACRO_PLACEMENT_TCL``     ``cd_upk_buf_macros.tcl``     the macro placer's two columns of tiles on the west edge of
                            for cd_upk_buf                cd_upk_buf stood in the way of the ports there, and global
                                                          routing overflowed (see Layout)
                            ``syn/tile_columns.tcl`` for  stands the slot RAM tiles in columns with their pin edges
                            ``cd_stm_tx`` and             towards the logic
                            ``cd_stm_raw``
``VERILOG_TOP_PARAMS``      from ``syn/blocks.txt``       a sub-block takes the parameters its unit gives it
``DESIGN_NICKNAME``         the block name                keeps the results of each block in a folder of its own
``SYNTH_CANONICALIZE_TCL``  ``syn/rename.tcl``            gives a block of a shared module (the cd_upk reader) the
                                                          block name as its module name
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

Every data port gets all of these delays against both clocks. A path that starts or ends at a port and crosses into the other clock is cut, so a path from a port only counts against the clock of the logic it reaches, and no table of port domains is needed. Such a path is a crossing outside the block, and it is timed where its two ends are registers, in ``cd_top``. Data inputs are driven by a ``BUFx2_ASAP7_75t_R`` and outputs carry 4 fF. Reset inputs get no driving cell, because they come from a buffered reset tree.

The port delays count from the clock at the clock pin of one of the block's own registers (``-reference_pin``), not from the clock port. The flops on the far side of a port hang on the same clock tree, so their launch follows the same insertion delay. Before clock tree synthesis the clocks are ideal and nothing changes. After it, a delay counted from the clock port would add the whole insertion delay to every hold check from an input: the first layout of cd_axm stopped in clock tree synthesis with 4,340 hold violations of up to 307 ps, most at the RAM macros' write data, which comes almost straight from the unit's inputs, after 7,013 hold buffers reached the resizer's limit. The insertion delay there was about 370 ps. With the reference pin the same run needed 71 hold buffers.

The timing exceptions are these:

* Every register-to-register path between ``lclk`` and ``aclk``, in either direction, has a maximum delay of one ``lclk`` period (2,083 ps) with the clock latency ignored, and no hold check. Every crossing goes through ``cd_sync``, ``cd_async_fifo`` or the handshakes built on them in cd_sbd, cd_pwr and cd_reg, so the clocks have no phase relation to time against. The bound is what the crossings need. A Gray pointer of ``cd_async_fifo`` written on ``lclk`` can change in every ``lclk`` cycle, so its bits must arrive within one such period of each other, and the configuration and status buses of ``cd_reg_xfer`` must settle before the toggle behind them is sampled. OpenSTA 3.1.0 has no ``-datapath_only``, so the library setup time of the capturing flop still counts, which is a little pessimistic. These paths form the ``path delay`` group of the timing report (``clock crossings``). After synthesis the crossings have 1,790.9 ps of slack in cd_pwr, 1,789.3 ps in cd_sbd and 1,893.9 ps in cd_reg, and the slack of each clock is the same as under the asynchronous clock groups that the bound replaced (649.5, 642.5 and 200.2 ps on ``lclk``).
* The timing of a synthesized netlist ignores paths from the reset ports, cuts the outputs of every ``cd_rst_sync`` out of the timing graph and turns off recovery and removal checks. Reset nets are unbuffered before placement, so we time data pins only. A reset synchronizer drives about 9,500 pins of ``cd_top`` through one cell, and without the cut the slew of that net spills into every data path through a gate that also sees the reset. Layout times the resets.

No clock uncertainty is applied, so the slack in the tables has to cover clock jitter.

Synthesis results
-----------------

Each unit was run with ``make synth UNIT=<unit>`` on its own and ``cd_top`` with ``make synth``, which takes about 25 minutes on an otherwise quiet machine. Area is the standard cells plus the macros, from the liberty files. The worst slack is setup at WC with ideal clocks, under the port delays above.

========  =======  ==========  =======================  ===========  ============================================================
Unit      Cells    Area (um2)  Macros                   Slack (ps)   Critical path (stages of cells)
========  =======  ==========  =======================  ===========  ============================================================
cd_axs    45,135   15,239      39 32x46, 9 64x64,       216.8        ``pck_axs_wr_ready`` to the read address of the beat queue
                               14 128x64                             RAMs in ``u_wr.u_stage.u_build`` (5)
cd_axm    23,068   7,166       27 32x46, 8 64x64        161.0        ``upk_axm_wr_data`` to ``u_wr.wr_outstanding`` (25)
cd_stm    44,642   15,127      63 32x46, 8 64x64,       282.4        ``s_axis_tid`` to ``s_axis_tready`` (14)
                               raw builder RAMs
cd_pck    39,012   5,156       none                     334.0        ``trn_link_init`` to ``pck_axs_rd_ready`` (10)
cd_upk    119,798  23,137      30 64x64                 92.0         ``stm_upk_st_ready`` through the reader room check and the read
                                                                     arbitration to the link table ``u_buf.buf_next_q`` (21)
cd_crd    5,557    704         none                     282          ``pck_crd_starved`` to ``crd_pck_avail_next`` (12)
cd_rtx    42,236   8,806       8 128x64                 210.1        ``trn_link_init`` to ``u_tx.tx_seq_s1`` (14)
cd_lan    58,919   7,796       none                     471          ``trn_lan_tx_mode`` to ``lan_rtx_ready`` (8)
cd_trn    7,898    900         none                     890          ``sbd_trn_msg`` to ``map_far`` (12)
cd_sbd    5,210    783         none                     643          ``pwr_sbd_valid`` to ``sbd_pwr_ready`` (4)
cd_pwr    4,132    572         none                     680          ``lnk_in_reset`` to ``pwr_reg_pstate`` (3)
cd_reg    13,602   2,078       none                     222          ``psel`` to ``prdata`` (12)
cd_top    413,794  88,422      156 32x46, 55 64x64,     82.0         ``u_trn.trn_state`` through the push into ``u_axs.u_wr.u_stage.u_seg``
                               22 128x64                             to the descriptor FIFO ``u_stage.u_desc`` (21)
========  =======  ==========  =======================  ===========  ============================================================

For release 1.0.1 the changed units were synthesized again with ``make synth UNIT=<unit>``, and each netlist passes ``make gate UNIT=<unit>``: cd_axs 45,314 cells with 378.5 ps of slack, cd_rtx 41,885 cells and 221.1 ps, cd_trn 7,942 cells and 830.2 ps, cd_pwr 4,310 cells and 597.8 ps on ``lclk``, and the new cd_fec 35,177 cells and 420.6 ps. cd_lan and cd_crd have no RTL change in 1.0.1, cd_reg changes only its CD_ID value, and ``cd_top`` was not synthesized again.

For release 1.1 the units that the FEC option changes were synthesized again with ``make synth UNIT=<unit>`` and checked with ``make gate UNIT=<unit>``, which passes on every one of them. On ``lclk`` cd_rtx came to 43,145 cells with 334.0 ps of slack, cd_fec to 35,338 cells and 394.5 ps, cd_pck to 37,087 cells and 360.4 ps, cd_trn to 7,913 cells and 875.2 ps, cd_reg to 13,952 cells and 250.2 ps and cd_pwr to 4,346 cells and 649.5 ps (3,863.6 ps on ``aclk``). cd_lan grew by 2,518 cells to 61,523 for the bit-error tolerance of its lane words, with 419.7 ps on ``lclk`` and 768.3 ps on ``tclk``, which puts it just above the 60,000 cells of one layout run. The whole of cd_upk came to 115,165 cells with 13.0 ps of slack, against 159.3 ps before its slot-14 skip. Its worst path runs from ``axs_upk_rsp_ready`` to ``u_buf.buf_next_q`` and does not pass through the FEC mode, so we read it as a different mapping of the same path, to be watched in layout. cd_axs, cd_axm, cd_stm, cd_crd and cd_sbd have no RTL change in 1.1, and ``cd_top`` was not synthesized again.

An earlier merged tree was synthesized once more by the synthesis step of ``make gate UNIT=<unit>``, which runs the same flow, and every unit met 480 MHz with no failing endpoint:

========  =======  ==========  ===========
Unit      Cells    Area (um2)  Slack (ps)
========  =======  ==========  ===========
cd_axs    78,078   17,245      532.4
cd_axm    56,971   9,290       233.3
cd_stm    72,954   14,537      279.3
cd_pck    39,012   5,156       334.0
cd_upk    118,404  22,884      74.9
cd_rtx    42,407   8,796       384.3
========  =======  ==========  ===========

The units that changed for the release were synthesized again on their own, by ``make synth UNIT=<unit>`` or by the synthesis step of ``make gate UNIT=<unit>``. Each meets 480 MHz with no failing endpoint, and cd_upk stays above the size of one layout run.

========  =======  ===========  ==============================================
Unit      Cells    Slack (ps)   Change
========  =======  ===========  ==============================================
cd_upk    121,916  159.3        final receive path
cd_rtx    42,376   411.5        NAK rearm counted outside framed windows
cd_lan    59,005   468.5        reset on the transmit beat register
cd_pwr    4,236    730.1        Q-Channel queue rule, owed abort as one wire
========  =======  ===========  ==============================================

The table above keeps each unit's critical path from its own earlier run. The rows of cd_pck, cd_axm, cd_stm and cd_axs were run again once the sources packed their beats densely through the shared builder and cd_pck took a next-message beat beside a last beat, and ``cd_top`` was not run again after that change. The rows of cd_axs, cd_axm and cd_stm in the first table were run again once the message builder kept its beat queue in RAMs (see Cells of the message builder below).

cd_pck then had 62,948 cells (7,115 um2) once the sources gained their ``busy`` inputs and the raw source its next-message beat, and it missed 480 MHz by 22.3 ps on the sum of ten message lengths for ``pck_pwr_backlog``. It now has 39,012 cells (5,156 um2) and 334.0 ps of slack, both from ``make synth UNIT=cd_pck``. Most of the saving is on the read side of the slot buffer. Each of the four slots of a beat used to be a 32-way read of 128 bits, and now each slot comes from its own bank of eight rows (an 8-way read) followed by a 4-way rotation. The rest comes from one one-hot beat select shared by headers and continuation beats, which replaced a priority chain for the header and an indexed select for the continuation. The 4,096 buffer flops, their write enables and the 8-way write rotation are unchanged. The backlog sum now takes its operands from registers.

Every unit meets 480 MHz on its own, and so does ``cd_top`` (the table above), with no failing endpoint on ``lclk`` or ``aclk`` and no gated-clock check left to fail. ``cd_top`` is synthesized with the hierarchy kept, so no logic is restructured across unit ports, and two paths that passed in a flat unit failed there before their fixes:

* ``u_upk.u_prs.prs_stg_fill`` through the row allocation of ``u_upk.u_buf`` to ``buf_next_q`` (-525 ps in the first run). The register in front of the cd_upk slot walk and the room check that no longer waits on the staging fill fixed it.
* ``s_axis_tid`` through the discard select of cd_stm_tx into ``cd_seg_stage`` and the descriptor FIFO (-430 ps, 857 endpoints, once the staging moved into the shared module). cd_stm_tx now registers the stream beat before the segment decision.

``make synth`` of ``cd_top`` was run on an earlier merged tree (the builder with its queue in RAMs, the raw flit builder, the smaller cd_pck and the control-flit rule of cd_rtx). It came to 412,717 cells, 31,626 fewer than before, with 99.4 ps of slack on ``lclk`` and 3,403.6 ps on ``aclk`` and no failing endpoint, in 44 minutes beside a top-level simulation build.

A run of ``make synth`` on ``cd_top`` before the release fixes came to 412,675 cells with 88.5 ps of slack on ``lclk`` and 3,403.6 ps on ``aclk``, in 36 minutes on four cores of its own (1.9 GB peak).

The latest run of ``make synth`` on ``cd_top`` includes every release change of the RTL: the NAK rearm of cd_rtx_rx, the Q-Channel queue rule of cd_pwr_qch and the reset on the transmit beat register of cd_lan_tx. The one later change, the owed PWR_ABORT of cd_pwr_qch written as one wire, was proved equivalent to the synthesized module with the Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` passes (637 of 637 equivalence cells proven), so the run stands for the release RTL. It came to 413,794 cells (88,422 um2) with 82.0 ps of slack on ``lclk`` and 3,403.6 ps on ``aclk``, no failing endpoint on either clock and no gated-clock check. It took 1 h 22 min on four cores that a layout and testbench builds shared, with a peak of 1.9 GB. The worst path still ends at the descriptor FIFO ``u_axs.u_wr.u_stage.u_desc``. It now starts at the link state register of cd_trn and runs through the write path's ready into the push of ``u_stage.u_seg`` in 21 cells, and the same ``AND3x1`` that drives 21 pins takes 688 ps of it. By unit, counted from the hierarchical report: cd_upk 117,519, cd_lan 62,112, cd_axs 46,426, cd_stm 44,732, cd_rtx 42,561, cd_pck 39,792, cd_axm 23,204, cd_reg 13,879, cd_trn 7,875, cd_crd 5,335, cd_sbd 5,305, cd_pwr 4,106 and 948 cells at the top level. cd_lan grew by 1,180 cells with the reset on its 512 beat flops. The macros are unchanged at 156 ``fakeregfile_32x46``, 55 ``fakeregfile_64x64`` and 22 ``fakeregfile_128x64``, 101 of the first being the builders' slot RAMs.

Clock gates
-----------

Under ``CD_SYNTH_MACROS`` ``cd_clk_gate`` is an explicit instance of ``ICGx1_ASAP7_75t_R``, with ``test_en`` on the cell's SE pin. The behavioural latch and AND gate remain for simulation. We place the cell by hand because the platform puts ``ICG*`` on its don't-use list, which only keeps the mapper from choosing it. Left to the mapper, the latch and AND gate are timed as a transparent latch that may borrow the whole low phase, and the gating check at the AND gate then fails. The ICG's enable is checked like a flop's data input instead, against the next rising edge less the cell's setup time.

A small synthesis run of one ``cd_clk_gate`` between two flops on ``lclk`` maps the gate to ``ICGx1_ASAP7_75t_R``. OpenSTA then gives a setup check at the ICG's ENA pin with 1,919.6 ps of slack (60.1 ps library setup) and no gating check on the AND gate.

Cells of the message builder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shared message builder (``cd_msg_build``) first kept its beat queue as eight 512-bit entries in flops, written twice and read twice a cycle, behind an emission stage with a 384-bit carry of left-over slots. Each bit of the queue paid for a three-way write select and two eight-way read selects, which came to about 20,000 cells in every unit with a builder. The queue now sits in 8 x 128 RAMs behind ``cd_ram_1r1w``, one per slot and one for the headers, kept twice so that the head and the entry behind it are read from different RAMs. A group is rotated by the slot position and each slot RAM writes it into the open entry or the one behind it, so the carry register and its select went too. The RAMs are below the wrapper's size for macros, so the builder sets ``MACRO``, and each becomes three ``fakeregfile_32x46`` tiles (27 a builder).

==========  ===============  ==============  =========================================
Unit        Cells before     Cells after     Slack after (ps)
==========  ===============  ==============  =========================================
cd_axs      78,078           45,135          216.8
cd_axm      56,971           23,068          161.0
cd_stm      72,954           44,419          299.2
==========  ===============  ==============  =========================================

The counts before are from the synthesis step of ``make gate`` on the tree with the flop queue, and the counts after from ``make synth UNIT=<unit>``. ``make gate`` passes on the three new netlists. A quick Yosys and ABC run of the builder alone onto the ASAP7 libraries, which maps for delay like the flow but without its buffering, gives 3,216 cells with side rows and 2,052 without, against 9,787 for an earlier step with the data in two 512-bit RAM banks by entry parity and the carry register still in place. The worst path of cd_axs now runs from ``pck_axs_wr_ready`` through the pop count to the read address of the beat queue RAMs. It has only five cells, but the address drives 27 tiles with no buffering before placement.

Where the cells of cd_axs go
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

cd_axs first synthesized to about 125,000 cells, twice what one unit layout can take on our machines. Its two staging RAMs were already macros, so nearly all of the count was flops and the select logic in front of them. To see which sub-block held them we ran Yosys on cd_axs with its hierarchy kept (``read_slang --keep-hierarchy``, then ``proc``, ``memory``, ``techmap``). The counts are generic gates before ABC and the liberty, so the totals differ from the flow's, but the shares hold. The two ``cd_ram_1r1w`` instances are left out, because the flow places them as macros. ASAP7 has no flop with an enable, so each enabled flop bit also costs a select cell after mapping.

================================  ===========  ======  =======  ===========================================
Sub-block                         Yosys cells  Flops   2:1 mux  Contents
================================  ===========  ======  =======  ===========================================
read ID lists (``u_rd.u_list``)   21,918       4,872   13,412   head and tail of 256 IDs, next of 128 tags,
                                                                two read ports on head and on tail
write ID lists (``u_wr.u_list``)  18,101       3,783   11,240   the same for 64 tags
read half (``u_rd``)              9,908        3,200   5,757    read table of 128 entries, R unpack, drain
write half (``u_wr``)             7,216        1,126   934      write table, 64 AW-number compares, drain
write staging logic               5,482        726     4,348    strobe row, 512-bit emission select
message queue (``u_msgq``)        3,730        2,101   1,588    four 523-bit entries
AW queue (``u_awq``)              3,283        1,631   1,544    16 AW headers
free tag FIFOs                    3,351        1,325   1,350    128 and 64 tags
R queue and the small queues      2,471        1,468   877      R, AR, descriptor and B queues
total without the RAMs            75,460       20,232  41,050
================================  ===========  ======  =======  ===========================================

The two ID lists held more than half of the logic, because each kept its 256-entry head and tail tables in flops and read them through 256-to-1 selects on two ports. They now sit behind ``cd_ram_1r1w``. Each list has a tail RAM and two head RAMs of 256 x 7, one written by pushes and one by pops, so that every table needs one write port and one registered read port (the unit description of cd_axs has the details). At 1,792 bits a table is below the size at which the wrapper picks macros by itself, so the lists set its ``MACRO`` parameter and each table becomes two ``fakeregfile_128x64``. The ID and ARLEN of the read table and the IDs of the write table moved into RAMs in the same way, and a priority encoder over the busy bits replaced the two free-tag FIFOs.

``make synth UNIT=cd_axs`` then gave 60,058 cells and 449.8 ps of slack, with 14 more macros than before (12 for the lists, one each for the two tables). A run with the free-tag FIFOs still in place gave 67,371 cells. That left the unit at the 60,000 cells of one layout, with no margin, so two more flop tables went:

* The beats-returned count of the read table (128 x 8, counted up every R beat and read through a 128-way select) is now a 128 x 8 RAM, one more ``fakeregfile_128x64``. Each beat reads the count of its tag in the cycle the head tag is known and writes the incremented value back in the next cycle. A read beside the write of the same tag returns the old word, so the last write is forwarded. The counts own the write port, so a new tag is not cleared at its push. A flag per tag, set at the push and cleared by the first count, makes the word read as zero instead.
* The AW numbers of the write table (64 x 9 flops without reset, each compared with the WLAST count for the drain) are replaced by a 64 x 6 queue of the tags still waiting for their WLAST, in AW order, and a flag per tag that each WLAST sets on the oldest of them. The checker keeps the AW numbers and asserts that the flags follow the old rule.

==================================  =======  ==========  ===========
``make synth UNIT=cd_axs``          Cells    Area (um2)  Slack (ps)
==================================  =======  ==========  ===========
before                              60,058   14,870      449.8
beats-returned count in a RAM       54,724   14,471      496.3
and the WLAST queue                 53,745   14,264      479.8
==================================  =======  ==========  ===========

The last run also has the R and B fields zeroed while their valid is low (see the reset check below), which costs about 50 cells. The unit now has about 6,000 cells of margin. The largest flop tables left are two 256-bit flag vectors per list, the per-tag links of the lists, and the AW queue, message queue and strobe row in ``cd_axs_wstage``.

Cells of cd_stm
---------------

cd_stm came to 89,224 cells with its stream staging and side RAMs already in macros, so the count was flops and selects. We counted its sub-blocks as for cd_axs (Yosys with the hierarchy kept, generic gates, the RAM macros left out). Half the flops were the two raw flit queues, 8 x 512 each in ``cd_fifo``, and every queue bit paid for an enable select and an eight-way read select.

=====================================  ===========  ======  ===========  ======  ==========================================
Sub-block                              Cells        Flops   Cells        Flops   Contents now
                                       before       before  now          now
=====================================  ===========  ======  ===========  ======  ==========================================
raw flit queues (two)                  15,570       8,216   214          28      16 x 512 RAM each, RAM read register as
                                                                                 the head
raw flit control and status queue      1,208        20      1,217        21      flit counts, header select, good or cut
TDEST table                            in receive           4,664        2,056   256 x 8 behind ``cd_ram_1r1w`` (flops)
receive parse, open packets, cut       12,478       3,375   7,075        1,407   TKEEP buffer, 256 open bits, search in
                                                                                 groups of 16
receive output queue                   1,842        1,208   1,842        1,208   two beats of 601 bits
segment staging (``cd_seg_stage``)     in transmit          3,246        615     side row, segment tracker
transmit builder and packet state      13,561       1,192   9,188        577     open and discard bits per TID, emission
                                                                                 select
message and descriptor queues          4,323        2,346   4,323        2,346   four 523-bit message beats
total without the RAMs                 48,982       16,357  31,769       8,258
=====================================  ===========  ======  ===========  ======  ==========================================

Three changes made the difference. The raw queues are RAMs now, tiled into ``fakeregfile_32x46`` macros by the wrapper, and the read register itself is the queue head, so no output flops are needed. The macros keep their read data for one cycle only, so a head that waits is read again in every cycle, which costs a select on the 4-bit read address and nothing on the data. The next packet to close after a link loss is found in two registered steps (lowest open TID in each group of 16, then the lowest group) instead of one 256-step priority chain. The TDEST table moved behind the RAM wrapper and is read in the cycle after the pick. At 2,048 bits the wrapper still builds that table in flops, so it is the largest block left, next to the message queue. The staging logic moved into ``cd_seg_stage`` and is shared with cd_axs and cd_axm, which changed no count.

With ``make synth UNIT=cd_stm`` the unit now comes to 47,566 cells (from 89,224) with 36 ``fakeregfile_32x46`` and 8 ``fakeregfile_64x64`` macros, and a worst slack of 330.7 ps with no failing endpoint. That is below the roughly 60,000 cells of one layout run, but the layout itself was not run.

In ``cd_top`` cd_stm then missed by 430 ps at 857 endpoints, all in ``u_stm.u_tx``. The paths started at ``s_axis_tid``, went through the TID select of the discard bits and the push into ``u_seg``, and ended at the descriptor queue ``u_desc`` and the pending descriptor ``u_seg.seg_pend_desc``. The flat unit run had met because there the tool could restructure across cd_seg_stage. ``make synth UNIT=cd_stm SYNTH_HIERARCHICAL=1`` shows the same failure on the unit alone (-286 ps, 857 endpoints). The stream input is now registered in front of the segment decision, and the hierarchical unit run gives a worst slack of 92.8 ps with no failing endpoint, at 50,299 cells. Its worst path now starts at the registered TID and still ends at ``u_desc`` (21 stages). The push into ``u_seg`` is driven by one small gate with a fanout of 26, which alone takes 674 ps there, so that net is the place to look if the margin shrinks. The flat run in the table went from 47,566 to 49,631 cells for the roughly 600 flops of the input register. ``cd_top`` was not synthesized again.

Pipeline and size of cd_upk
---------------------------

cd_upk first missed by 608 ps and came to 210,405 cells. It now registers each beat from cd_rtx together with a header decode of its four slots, and the next cycle does the slot walk, the staging-row placement, the write-queue ranking and the B slot flags. The B queue write follows one cycle later. The walk no longer counts down slot by slot, because with the lengths decoded in the first stage a header position only depends on the carried count and the lengths before it. The read arbitration of the receive buffer no longer waits on the staging logic either, because a reader's room is computed from its occupancy, the row landing for it and the consumer's ready. In ``cd_top`` the register in front of the walk takes the read data of the cd_rtx staging RAM out of the walk's path, and the room check takes ``prs_stg_fill`` out of the path to ``buf_next_q``. The AR path through cd_upk grew from two cycles to three.

We counted the cells of each sub-block with a quick Yosys run: ``read_slang`` and ``synth -flatten`` on the sub-block, then ``dfflibmap`` and ``abc`` onto the ASAP7 slow-corner libraries, mapped for area. These counts come out below the flow's, which maps for delay, but they show where the cells go. ASAP7 has no cheap 2:1 mux, so every bit of a binary select costs about two cells. Most of the savings came from writing the wide selects as one-hot AND-OR terms, which map to AO222 and AO22 cells, with a register's own value as one more term in place of an enable.

===================  ============  ============  =========  =========  =============================================================
Sub-block            Cells before  Flops before  Cells now  Flops now  Largest consumers now
===================  ============  ============  =========  =========  =============================================================
cd_upk_prs           not counted   4,761         27,999     5,656      staging rows (2,560 flops) and write queue (2,048 flops), each
                                                                       bit a select of five or six terms, and the beat register
cd_upk_buf           32,756        1,721         19,381     1,721      link table (1,536 flops) with six 192-way lookups, and the
                                                                       three-way row select in front of each reader
cd_upk_rdr (each)    9,220         1,557         7,440      1,560      ring of eight slots (1,024 flops) and output beat (512 flops),
                                                                       in each of the WR, RSP, ST and RAW readers
cd_upk_rdr (RD)      9,220         1,557         5,398      1,176      the same ring, one output lane
cd_upk_bq            23,207        5,064         1,200      32         four banks of 16 x 82 flops before, now one 64 x 330 RAM
                                                                       (six ``fakeregfile_64x64`` tiles)
===================  ============  ============  =========  =========  =============================================================

With ``make synth UNIT=cd_upk`` the unit now comes to 121,062 cells with a worst slack of 88.2 ps and no failing endpoint (see the table above). The first pipelined version, before the one-hot selects, came to 142,206 cells with 56.6 ps. That is still above the 60,000 cells that one layout run can take on these machines. Every sub-block is below it, so the unit fits if its sub-blocks are laid out on their own (see the next section). The next step for the whole unit is one link-table lookup after the read grant in place of one per class, which puts the lookup behind the arbitration and needs its own timing check. The staging rows, the write queue, the reader rings and the output beats are flops the architecture needs (about 12,000 of them), so a unit of 60,000 cells needs an architecture with fewer of them, for example rings shared between classes.

Sub-blocks of cd_upk
--------------------

cd_upk is laid out by its sub-blocks, because the whole unit is twice the size of one layout run. ``syn/flow.sh`` takes a module of the unit as the top, reads it with the unit's own file list and runs it with the same ``config.mk`` and SDC as a unit. Its ports get the clock and port delays of the Constraints section, as a unit's do. ``syn/blocks.txt`` lists the sub-blocks with the parameters that cd_upk gives them, and the flow passes those to ``read_slang``. The reader is instantiated five times with three sets of parameters, so it is three blocks. A module that the list does not name can still be given as ``SUB`` and then keeps its defaults.

A hierarchical layout needs every block under a module name of its own, so the three reader blocks cannot all be ``cd_upk_rdr``. The flow reads the RTL under the module's name, and its canonicalize step (``syn/rename.tcl``) then renames the elaborated top to the block name. Synthesis, timing and layout run under the block name from there on, so the netlist of ``cd_upk_rdr_single`` contains ``module cd_upk_rdr_single``. The RTL keeps one reader module.

A line of ``syn/blocks.txt`` can also name an SDC addition (``sdc=<file>``), which ``constraint.sdc`` reads last. The parser, the buffer, the B queue and the three reader blocks all take the port budgets of ``syn/cd_upk_budget.sdc``, described below. The buffer's line names ``syn/cd_upk_buf.sdc``, which only reads that file.

Each row below is from ``make synth UNIT=cd_upk SUB=<block>`` under those budgets, run one at a time beside other jobs. The parser and reader rows were run through ``syn/flow.sh`` with a copy of ``syn/blocks.txt`` that names the budget file on their lines. Every run took under 10 minutes and under 0.5 GB. Area includes the macros. The worst path of every reader block is the consumer's ready through to ``rdr_free``, a path of two gates that takes 625 ps of outside logic before it and the buffer's arbitration after it.

=====================  ============  =====================  ======  ==========  ===========  ==============================================
Block                  Instances     Parameters             Cells   Area (um2)  Slack (ps)   Critical path (stages of cells)
=====================  ============  =====================  ======  ==========  ===========  ==============================================
``cd_upk_prs``         ``u_prs``                            37,734  5,442       57.3         write queue read pointer to ``prs_wq_class`` (6)
``cd_upk_buf``         ``u_buf``                            22,570  8,180       7.4          ``buf_wq_class`` to ``buf_in_cnt`` (10)
``cd_upk_rdr``         WR, ST        none                   10,729  1,561       35.2         ``rdr_out_ready`` to ``rdr_free`` (2)
``cd_upk_rdr_single``  RD            ``SINGLE=1``           7,594   1,127       28.2         ``rdr_out_ready`` to ``rdr_free`` (2)
``cd_upk_rdr_hdr``     RSP, RAW      ``HDR_BESIDE=1``       11,965  1,765       25.1         ``rdr_out_ready`` to ``rdr_free`` (2)
``cd_upk_bq``          ``u_bq``                             1,960   1,575       489.4        ``bq_in_valid`` to the write pointer (16)
=====================  ============  =====================  ======  ==========  ===========  ==============================================

``cd_upk_buf`` has 24 ``fakeregfile_64x64`` tiles and ``cd_upk_bq`` six. With each reader counted once per instance the blocks add up to 115,246 cells, against 115,690 for the flat unit, which ``make synth UNIT=cd_upk`` now times at 43.6 ps of slack with no failing endpoint (11 min 49 s, 0.75 GB). The largest block, ``cd_upk_prs``, is well below the 60,000 cells of one layout run, so no RTL split is needed. ``cd_upk_hdr`` is a combinational decoder inside the parser and the readers, not a block of its own. The parser's ``prs_fec_on`` also keeps the unit's 625 ps, which is pessimistic because in cd_upk it comes from a register of cd_trn that only changes while no lane is in data mode.

Port budgets between the sub-blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Under the unit SDC alone the block timings do not add up to the unit. The buffer's ``buf_rdr_occ`` comes straight from a reader register, so the 625 ps input delay charged the buffer's path to ``buf_next_q`` with about 400 ps that it does not have, and it failed by 79.3 ps. In the other direction ``buf_in_cnt``, ``buf_in_skip`` and ``buf_in_data`` are combinational outputs that a reader takes into its ring and output beat in the same cycle, and the reader needs far more than 625 ps of the cycle for them.

``syn/cd_upk_budget.sdc`` therefore splits every path from one block of cd_upk into another at one time in the cycle. The driving block gets an output delay of the period minus the split and the receiving block an input delay of the split, so the two add up to 2,083 ps and a path that meets both budgets meets the cycle. Every split sits a little above the driver's worst arrival in its own netlist (WC, ideal clocks), and the receiver gets the rest. There are two exceptions. The B slots run from parser registers into the size check of ``cd_upk_bq``, which has time to spare, so their split sits halfway into the spare time. The six outputs from the parser to the buffer take their splits from the routed parser instead (see Layouts of the sub-blocks), at least 20 ps above its arrivals there and rounded up to 10 ps, except ``prs_wq_class``. Ports that face logic outside cd_upk keep the unit budgets.

The slack columns are the worst slack of any path through the port under the split, in the driver's netlist and in the receiver's. For the readers it is the worst of the three blocks.

==================  =================  ==========  ===========  =============
Driving port        Receiving port     Split (ps)  Driver (ps)  Receiver (ps)
==================  =================  ==========  ===========  =============
``prs_stg_data``    ``buf_stg_data``   200         90.1         603.4
``prs_stg_fill``    ``buf_stg_fill``   210         91.6         155.3
``prs_pend_zero``   ``buf_pend_zero``  240         70.0         307.9
``prs_wq_valid``    ``buf_wq_valid``   380         80.3         42.4
``prs_wq_class``    ``buf_wq_class``   370         57.3         7.4
``prs_wq_data``     ``buf_wq_data``    570         125.5        172.8
``buf_wq_pop``      ``prs_wq_pop``     1,700       1,278.6      68.6
``rdr_occ``         ``buf_rdr_occ``    250         34.8         150.9
``rdr_need``        ``buf_rdr_need``   480         36.2         154.8
``rdr_free``        ``buf_rdr_free``   730         25.1         32.3
``buf_in_cnt``      ``rdr_in_cnt``     880         37.4         34.1
``buf_in_skip``     ``rdr_in_skip``    850         58.9         72.0
``buf_in_data``     ``rdr_in_data``    900         103.7        182.3
``prs_b_valid``     ``bq_in_valid``    610         481.9        489.4
``prs_b_data``      ``bq_in_data``     610         502.4        496.5
==================  =================  ==========  ===========  =============

The path that did not fit ran from the parser's fill register through the buffer's staging take to the reader's count. The buffer's room check and count subtraction take 515 ps and a reader needs up to 1,158 ps from ``rdr_in_cnt`` to its flops, which left about 400 ps for the fill to reach the parser's port, and it arrived at 458 ps because the same register fans out into the slot walk and the staging-row selects of the parser. The parser now drives ``prs_stg_fill`` from a second copy of the fill register that feeds nothing else, and the fill reaches the port at 118 ps. The copy is stored inverted, because Yosys merges two flops with the same inputs and would have put the fanout back on the port. The count path of the buffer now starts at the write queue class (``buf_wq_class`` at 370 ps, out at 872.6 ps), and the split at 880 ps leaves 7.4 ps to the buffer and 34.1 ps to the reader.

No cycle is added and the parser's outputs are unchanged. ``cd_upk_chk``, which the unit bench and the top-level testbench both bind, asserts that ``prs_stg_fill`` equals the fill register in every cycle (``a_fill_copy``), and the new parser was proved equivalent to the one before the copy with the Yosys ``equiv_make``, ``equiv_simple -seq 2`` and ``equiv_induct -seq 2`` passes (23,780 of 23,780 equivalence cells proven, with the asynchronous resets turned into synchronous ones by ``async2sync``).

The budgets hold for the blocks as synthesized, with ideal clocks and no wires. A layout of the separate blocks must keep them, so each block's floorplan and later steps read the same file, and the assembled unit still has to be timed from the block netlists after layout.

Floorplans of the sub-blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every block passes ``make pnr UNIT=cd_upk SUB=<block> STOP=floorplan``, run one at a time beside a layout and testbench builds. Each run synthesizes the block again in ``build/pnr`` before the floorplan, so the times include synthesis, and each block takes its SDC addition into the floorplan's constraints. The die is the square that the flow derives from the design area and the utilization of Flow settings.

=====================  ===========  =================  ===========  ============  ==========
Block                  Die (um)     Design area (um2)  Utilization  Run time      Peak (GB)
=====================  ===========  =================  ===========  ============  ==========
``cd_upk_prs``         116.8        5,356              41 percent   7 min 14 s    0.54
``cd_upk_buf``         146.0        8,426              41 percent   11 min 20 s   0.45
``cd_upk_rdr``         64.5         1,587              41 percent   2 min 53 s    0.38
``cd_upk_rdr_single``  55.1         1,167              42 percent   2 min 27 s    0.36
``cd_upk_rdr_hdr``     68.4         1,787              41 percent   13 min 20 s   0.38
``cd_upk_bq``          82.1         1,647              26 percent   3 min 17 s    0.32
=====================  ===========  =================  ===========  ============  ==========

``cd_upk_bq`` runs at 25 percent. At 40 percent its core was 63 um square and macro placement stopped with ``MPL-0003`` (no valid tiling), because each tile with its 2 um halo is 12.4 x 32 um and two rows of three do not fit. The run times vary with the load of the machine more than with the block. The floorplans were made before the FEC change of the parser, with the earlier parser of 36,101 cells, and before the fill copy and the shared budgets. They have not been made again, and no sub-block has been laid out past the floorplan.

Sub-blocks of cd_rtx, cd_axs, cd_stm and cd_lan
-----------------------------------------------

A whole layout of cd_lan, cd_axs, cd_rtx or cd_stm takes two to three and a half hours and up to 16.4 GB, so we lay these units out by sub-blocks as well, with the same flow, ``config.mk`` and unit SDC as cd_upk. Each block is one module instance in the unit's top file, so every block keeps the module name it has in the RTL and no renaming is needed. What stays in the unit top is glue: the error mode or flush register of the unit, a wake register in cd_lan, and the few gates that combine the blocks' status flags. Synthesized with the blocks as black boxes it comes to 16 cells in cd_rtx and cd_axs, 14 in cd_stm and 7 in cd_lan.

Every row below is from ``make synth UNIT=<unit> SUB=<block>`` with the block's SDC addition. Each synthesis took under two minutes and under 0.45 GB, two at a time on five cores. Area includes the RAM macros.

==========  ==============  =========  ==============  ======  ==========  ==========  ===================================================
Unit        Block           Instance   Macros          Cells   Area (um2)  Slack (ps)  Critical path (stages of cells)
==========  ==============  =========  ==============  ======  ==========  ==========  ===================================================
cd_rtx      ``cd_rtx_tx``   ``u_tx``   8 128x64        17,772  4,939       388.6       ``tx_acked`` to ``tx_idle`` (23)
cd_rtx      ``cd_rtx_rx``   ``u_rx``   none            25,529  3,954       423.3       ``rx_hdr_v`` to ``rx_hdr_ack``, under its split (3)
cd_axs      ``cd_axs_rd``   ``u_rd``   8 128x64        17,901  4,758       611.2       ``axs_rd_open`` to ``s_axi_arready`` (3)
cd_axs      ``cd_axs_wr``   ``u_wr``   39 32x46,       26,745  10,509      533.1       ``pck_axs_wr_ready`` to a slot RAM read address in
                                       9 64x64,                                        ``u_stage.u_build`` (4)
                                       6 128x64
cd_stm      ``cd_stm_tx``   ``u_tx``   39 32x46,       16,205  7,106       288.3       ``s_axis_tid`` to ``s_axis_tready`` (13)
                                       8 64x64
cd_stm      ``cd_stm_rx``   ``u_rx``   none            25,034  3,527       812.2       ``rx_open`` to ``rx_busy`` (11)
cd_stm      ``cd_stm_raw``  ``u_raw``  51 32x46        2,333   4,439       524.1       ``stm_flush`` to a slot RAM write address in
                                                                                       ``u_build`` (5)
cd_lan      ``cd_lan_tx``   ``u_tx``   none            20,079  2,491       494.6       ``tx_mode`` to ``lan_rtx_ready`` (7), on ``tclk``
cd_lan      ``cd_lan_rx``   ``u_rx``   none            43,456  5,880       733.2       ``fec_on`` to the descrambler state (16)
==========  ==============  =========  ==============  ======  ==========  ==========  ===================================================

Only the two blocks of cd_lan take parameters, and cd_lan gives them their defaults (``LANES=18 DATA_LANES=16 IDX_W=5 WORD_W=32 BEAT_W=512``). ``syn/blocks.txt`` still lists them, so that a change of the unit's values shows up there. The blocks of each unit add up to within 4 percent of the flat unit's count (43,301 against 43,145 for cd_rtx, 44,646 against 45,314 for cd_axs, 43,572 against 42,943 for cd_stm and 63,535 against 61,523 for cd_lan).

Two blocks are above the 25,000 cells that we aimed for:

* ``cd_lan_rx`` had 43,456 cells. One lane of its alignment and lane test (``cd_lan_rx_lane``, 516 cells from ``make synth UNIT=cd_lan SUB=cd_lan_rx_lane``) is a module, but the 18 lanes only come to 9,288 cells, and the other 34,000 or so were the map select, delay lines, deskew, descramblers and gearbox in the always blocks of cd_lan_rx itself. The flow cannot split a module below its instances, so the RTL now splits the receive half at the mapped words (``rx_word_r2``): ``cd_lan_rx_map`` holds the input registers, the 18 lane checks and the receive map, and ``cd_lan_rx`` keeps deskew, delay lines, descramblers, gearbox and framing. ``make synth UNIT=cd_lan SUB=cd_lan_rx_map`` gives 27,010 cells and ``SUB=cd_lan_rx`` 17,348 cells, on the RTL that also takes the receive phase from SYNC (60,915 cells and 454.8 ps for the flat unit). With the unit's 625 ps on every port they had 928.2 and 665.3 ps of slack. The ports between them now take split budgets (see Port budgets of the blocks), under which they have 555.4 and 554.1 ps. The table above gives cd_lan_rx before the split.
* ``cd_axs_wr`` has 26,745 cells, 7 percent over. Its one large child is the write staging ``u_stage`` (``cd_axs_wstage``), and taking that out would leave the rest of the write half as logic around a black box, which the flow cannot floorplan. We keep it whole.

Port budgets of the blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each block has an SDC addition (``syn/<block>.sdc``) for the ports that face a neighbour or the glue. Ports that are wired straight to a port of the unit keep the unit's 625 ps from the Constraints section. The figures come from the assembled unit:

::

   make synth UNIT=cd_rtx SUB=cd_rtx_tx
   make synth UNIT=cd_rtx SUB=cd_rtx_rx
   syn/flow.sh assemble cd_rtx build/synth

The assemble step synthesizes the unit top with its blocks as black boxes, links the glue with the blocks' own netlists in OpenSTA and times the whole unit under the unit SDC at WC with ideal clocks. For every port of every block it prints a figure. An input gets the latest arrival at its loads inside the block, and an output gets the period less the earliest required time at its loads outside the block, where a port of the unit counts with its 625 ps. ``syn/flow.sh ports <unit> build/synth <block>`` prints the same kind of figures from one block's netlist, with every port delay at zero, and a port on ``aclk`` is measured against the ``aclk`` period. The step reads the SDC without its port delays and sets its own. OpenSTA 3.1.0 crashed (segmentation fault) at the first path search of a block with both clocks when the step replaced the SDC's port delays, because it drops a port's delays on the other clock but keeps them in an index. ``syn/flow.sh ports cd_pwr build/synth`` now runs through on cd_pwr (4,366 cells). Its latest output is ``pwr_reg_pstate`` at 385.1 ps from the Q-Channel state register, the input that needs most is ``cfg_wpol_window`` with 827.6 ps to the width policy registers, and ``lnk_in_reset`` reaches ``pwr_reg_pstate`` through gates in 137.2 ps. The assemble step cannot take cd_upk, whose three reader blocks are one module in the RTL, so the glue cannot tell them apart.

These figures are what a path uses, not what it may use. On a path between two blocks the driver's arrival and the receiver's need add up to less than the period whenever the assembled unit meets timing, so they cannot serve as the two budgets. A block that is laid out against its neighbour's measured figure may spend all the spare time of the path, and so may the neighbour, and together they miss the cycle. A path between two blocks is therefore split at one time in the cycle, as in cd_upk. The receiver gets an input delay of the split and the driver an output delay of the period less the split, so the two add up to exactly 2,083 ps, and two layouts that meet their own budgets meet the cycle together. We put each split halfway into the spare time of the path and round it to 10 ps. ``syn/split_budget.tcl`` applies a table of splits to whichever of the two blocks is being run and stops the run if a port of the table is missing. The tables are ``syn/cd_rtx_budget.sdc`` and ``syn/cd_lan_rx_budget.sdc``. Ports between a block and the glue keep the assembled figure rounded up to 10 ps, because the glue is only a few gates and a register that the assembled unit times with the block netlists.

Timed this way, every assembled unit meets 480 MHz:

==========  ==========  ===========================  =================
Unit        Glue cells  Slack on ``lclk`` (ps)       Failing endpoints
==========  ==========  ===========================  =================
cd_rtx      16          388.6                        0
cd_axs      16          533.1                        0
cd_stm      14          288.3                        0
cd_lan      7           494.6 (831.8 on ``tclk``)    0
==========  ==========  ===========================  =================

In cd_rtx the receiver drives nine of the transmitter's inputs. The table gives the figures of the assembled unit, the split and the time that each side has left under it.

========================================  ============  ===========  ==========  ==========  ==========
Signal (receiver, transmitter)            Arrival (ps)  Needed (ps)  Split (ps)  Receiver    Transmitter
                                                                                 slack (ps)  slack (ps)
========================================  ============  ===========  ==========  ==========  ==========
``rx_cum_ack``                            123.8         969.5        620         496.2       493.5
``rx_hdr_valid``                          178.3         716.2        770         591.7       596.8
``rx_hdr_ack``                            146.6         1,087.3      570         423.4       425.7
``rx_hdr_nak``                            125.6         350.9        930         804.4       802.1
``rtx_crd_starved``, ``rx_hdr_starved``   148.6         142.0        1,040       891.4       901.0
``rx_dup``                                93.4          65.3         1,060       966.6       957.7
``rx_nak_req``                            93.4          65.1         1,060       966.6       957.9
``rx_burst_end``                          93.1          95.3         1,040       946.9       947.7
``rx_flit_start``                         1,099.9       104.5        1,540       440.1       438.5
========================================  ============  ===========  ==========  ==========  ==========

``rx_cum_ack`` needs 969.5 ps because it also runs through the transmitter to ``tx_idle`` and ``tx_busy``, which leave the unit with 625 ps. ``rx_flit_start`` arrives late because it is combinational from ``trn_fec_on`` through the receiver's framing. ``rtx_crd_starved`` is also an output of the unit, and its output delay of 1,043 ps under the split covers the unit's 625 ps. The need of ``rx_hdr_starved`` (142.0 ps) is from ``syn/flow.sh ports`` on the transmitter, because the assembled figure of that output is the unit port's. Under the split ``make synth UNIT=cd_rtx SUB=cd_rtx_rx`` gives 423.3 ps of slack, on ``rx_hdr_ack``, and ``SUB=cd_rtx_tx`` keeps its 388.6 ps from ``tx_acked`` to ``tx_idle``.

In cd_lan the map block drives four buses of the receive block from its own registers, split in the same way.

===================  ============  ===========  ==========  ==========  ==========
Signal               Arrival (ps)  Needed (ps)  Split (ps)  Map slack   Receive
                                                            (ps)        slack (ps)
===================  ============  ===========  ==========  ==========  ==========
``rx_word_r2``       104.8         698.0        740         635.2       645.0
``rx_eidle_r2``      101.2         150.0        1,020       918.8       913.0
``rx_active``        188.3         787.6        740         551.7       555.4
``rx_phys_err``      147.3         212.1        1,010       862.7       860.9
===================  ============  ===========  ==========  ==========  ==========

Under the split ``make synth UNIT=cd_lan SUB=cd_lan_rx_map`` gives 555.4 ps of slack and ``SUB=cd_lan_rx`` 554.1 ps, both on ``rx_active``.

In cd_axs and cd_stm the blocks only meet through the glue, and every path from one block into another passes the glue's register (the error mode or flush register), so no split is needed there. A flag from the glue register (``axs_err_mode``, ``stm_flush``, ``tx_wake``) arrives at 130 ps, a port of the unit through one or two gates (``stm_block``, ``axs_rd_open``) at 660 to 690 ps, and a busy, idle or error flag that leaves the unit through the glue gates needs 680 to 720 ps. A flag that only reaches the glue register (``rx_clean``, ``raw_clean``) needs 100 ps. Two of the budgets change a result of the unit SDC:

* ``cd_lan_tx`` runs on ``tclk`` and has no ``lclk`` port, so under the unit SDC alone its ports get no delay at all and its 1,332.2 ps of slack only covered register to register paths. Its SDC addition puts the unit's port delays on ``tclk``, and the slack is then 494.6 ps.
* ``cd_stm_raw`` had only 29.1 ps under the unit's 625 ps on ``stm_flush``, which the flush register of cd_stm drives at about 125 ps.

An input budget from the assembled unit includes the glue's or neighbour's drive, and the block's own run adds the unit SDC's ``BUFx2`` driving cell on top, so the input side is a few picoseconds pessimistic.

Floorplans of cd_rtx, cd_axs, cd_stm and cd_lan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every block passes ``make pnr UNIT=<unit> SUB=<block> STOP=floorplan``, run two at a time on five cores beside a layout and testbench builds of other work. Each run synthesizes the block again in ``build/pnr`` and takes its SDC addition into the floorplan's constraints, so the times include synthesis, and the slack after synthesis is the same as in the table above. The peak is that of the largest process.

==============  ========  =================  ===========  ==========  =========
Block           Die (um)  Design area (um2)  Utilization  Run time    Peak (GB)
==============  ========  =================  ===========  ==========  =========
``cd_rtx_tx``   113.6     5,053              41 percent   5 min 54 s  0.38
``cd_rtx_rx``   101.4     3,996              41 percent   3 min 28 s  0.41
``cd_axs_rd``   111.6     4,947              41 percent   4 min 29 s  0.39
``cd_axs_wr``   170.5     11,694             41 percent   6 min 38 s  0.44
``cd_stm_tx``   142.7     8,145              41 percent   6 min 21 s  0.39
``cd_stm_rx``   95.9      3,576              41 percent   2 min 54 s  0.41
``cd_stm_raw``  118.7     5,618              41 percent   3 min 23 s  0.33
``cd_lan_tx``   80.9      2,594              42 percent   3 min 14 s  0.41
``cd_lan_rx``   123.2     6,082              41 percent   5 min 17 s  0.52
==============  ========  =================  ===========  ==========  =========

The table is of the first floorplans, at the default 40 percent. ``cd_stm_tx`` and ``cd_stm_raw`` each hold one of the two builders of cd_stm with its slot RAM tiles (47 and 51), and with the settings of cd_axm (25 percent, a density of 0.45 and a 6 um halo) macro placement found no room for them: a 6.08 x 16.8 um tile with 6 um on every side covers about 520 um2, five times its own area, so the 51 tiles of ``cd_stm_raw`` need 26,556 um2 against a core of 21,749 um2 (``MPL-0065``), and ``cd_stm_tx`` left the annealer no room beside its cells (``MPL-0040``). ``syn/config.mk`` now gives ``cd_stm_tx`` 18 percent and ``cd_stm_raw`` 15 percent with the same density and halo. Both then pass the floorplan with macro placement (dies of 212.5 and 192.5 um), global placement, a global route estimate with no overflow on any layer (13.7 and 18.8 percent of the routing resources in use) and detailed placement (``make pnr UNIT=cd_stm SUB=<block> STOP=floorplan``, then the flow's placement steps and a global route with congestion allowed, run by hand on the same folder on two cores), and macro placement gives the same result on every run. Those dies are replaced by the tiled floorplan below.

Tiled floorplan of ``cd_stm_tx`` and ``cd_stm_raw``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every pin of a slot RAM tile is on its west edge in M4. ``syn/tile_columns.tcl`` (``MACRO_PLACEMENT_TCL`` of the two blocks) therefore stands the tiles in columns and turns the pin edge of each column towards a channel of logic. A column holds tiles of one kind, with the tiles of one RAM next to each other, because they share the address and enables. Columns come in facing pairs, the west one mirrored so that its pins face east and the east one as drawn, with a channel between them, and the pairs stand back to back. The channels share the width that the columns leave, and a tile keeps its pins on M4 tracks because columns are only mirrored about the vertical axis. The flow's macro placer then finds every macro fixed and leaves them. The script stops the run if a tile is taller than the core, a column ends outside it, or a channel is narrower than two halos and 2 um.

The outer columns stand one halo (6 um) in from the core edge. In the first probe they stood at the edge, and the ports on the west edge of the die, which come in on M4, had to climb over the first column within the 1 um beside it. Global routing ended there with an overflow of 20, one track at most in any tile.

The blocks now run at 35 percent. Each probe was ``make pnr UNIT=cd_stm SUB=<block> STOP=floorplan``, then the flow's placement, clock tree and global route steps by hand in the same folder on two cores. ``cd_stm_raw`` gets a die of 126.7 um, against 192.5 um at 15 percent, with eight columns (seven of seven tiles and one of two) and channels of 15.9 um. Its global route ends with no overflow on any layer, and the total wirelength falls from 561,894 um to 247,609 um. The probe took 13 minutes and at most 0.8 GB. Usage of the routing resources per layer, in percent:

=======  ==========================  ===========================
Layer    ``cd_stm_raw`` at 15        ``cd_stm_raw`` at 35
         percent, placed by the      percent, in columns
         flow
=======  ==========================  ===========================
M2       20.8                        11.5
M3       24.0                        30.1
M4       18.5                        14.2
M5       21.0                        26.7
M6       18.1                        35.5
M7       5.4                         8.6
Total    18.7                        21.2
=======  ==========================  ===========================

Before its full layout, the script placed its 47 tiles without overlap on a core made at 35 percent by OpenROAD's ``initialize_floorplan`` outside the flow, in seven columns (five of ``fakeregfile_32x46`` and two of ``fakeregfile_64x64``) with channels of 22.8 um on a die of 152.9 um, against 212.5 um at 18 percent. Both blocks were then laid out in full with the columns (see Layout).

Cells of cd_lan
---------------

A unit layout can take roughly 60,000 cells, so cd_lan has to stay near that. Its 58,941 cells are 7,506 flip-flops, 6,468 buffers that drive the wide select lines, and select, scrambler and compare logic. The flip-flops sit in these sub-blocks (counts from the RTL).

==============================================  ==========  ==========================================================
Sub-block                                       Flip-flops  Select logic per bit
==============================================  ==========  ==========================================================
transmit beat register (no reset)               512
transmit words to the PHY                       576
transmit scramblers, lane assignment, control   565         word of each logical lane for the phase (up to 4 inputs),
                                                            then lane ``g`` picks among logical lanes 0 to ``g``
receive input registers                         594
lane alignment and lane test, 18 lanes          928         32-bit keystream and compare per lane
logical lanes after the map                     544         18 receive lanes for each of 16 logical lanes
deskew control                                  252         minimum as a tree of four levels
delay lines (no reset)                          2,112       5 inputs (delay 0 to 4 words)
deskewed words                                  528
descramblers and receive gearbox control        391
receive beat register (no reset)                512         3 inputs (x16, x8, x4)
lane error flags                                18
==============================================  ==========  ==========================================================

Two changes brought the unit from 68,183 to 58,941 cells and from -10 ps to +430 ps. The smallest skew is now found by a tree of pairs instead of a chain of 16 compare and select steps, which was the critical path. The transmit word select used to be a 16-input select per physical lane. The map always places logical lane ``k`` on physical lane ``k`` or above, because it takes good lanes in increasing order, so physical lane ``g`` now only picks among logical lanes 0 to ``g`` (168 inputs for 18 lanes instead of 288), and the gearbox step that picks the word of each logical lane for the current phase is shared by all physical lanes. The checker asserts the map order. The receive map select cannot be narrowed the same way, because the receive lanes can arrive in any order, and it is now the largest single select (9,216 inputs over the 512 bits).

Reset check of the netlists
---------------------------

A release needs the synthesized netlist, started from X in Icarus Verilog, to leave reset with every control output known. ``make gate UNIT=cd_pwr`` checks this for one unit, and ``UNIT`` can also name several units, which then run in turn. The target takes ``build/synth/results/asap7/<unit>/base/1_2_yosys.v`` when it is newer than every file under ``rtl`` and ``syn``, and otherwise runs the synthesis step of ``syn/flow.sh`` first, so it needs the same tools and memory as ``make synth UNIT=<unit>``.

``scripts/gate.py`` reads the unit's ports from the netlist, writes the port nets and the instance into an include file for the testbench ``dv/gate/tb_gate.v`` and runs it with ``iverilog`` and ``vvp``. The netlist is simulated with the ASAP7 cell models of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``. We leave out ``dff.v`` there, because it redefines the flops without their UDP tables for Verilator. The RAM macros take the project's own models in ``rtl/common/models``, because the platform's files for them have other ports. Nothing initializes a flop, latch or macro word, so the simulation starts with all of them at X.

The testbench runs ``lclk`` at 480 MHz and ``aclk`` at 100 MHz from time zero with both resets asserted. It releases ``arst_n`` after eight ``aclk`` cycles and ``lrst_n`` four ``aclk`` cycles later, because the link domain is held in reset while ``arst_n`` is low. Every other input is held at its idle level, which is 0, or 1 for an active-low input such as ``qreqn``. ``sb_rx_clk`` is sampled as data by cd_sbd and is held at 0 as well. The ``tclk`` input of cd_lan is driven with ``lclk``, because in ``cd_top`` it is ``lclk_tx``, the gated ``lclk``. Eight ``aclk`` cycles after ``lrst_n`` is released, well after the reset synchronizers, the outputs are sampled on four falling edges of ``aclk``. An output fails when any bit is X or Z in any sample.

Every output is checked except the wide payload buses below, which are 8 bits or wider and match one of these name patterns. Their value only counts while a valid or ready that is checked says so, and the datapath registers behind them have no reset. A narrow field behind a valid is checked like any other output, because it steers logic or leaves the block as control (AXI ID, address, length, size, burst, lock, strobe, last, and the stream TID, TDEST, TKEEP, TLAST and TUSER). Such a field must be known after reset, either from a reset on its register or because the design zeroes it while its valid is low. cd_axs, cd_axm and cd_stm do the latter at their output queues, whose words have no reset.

========================  ==============================================================
Pattern                   Reason
========================  ==============================================================
``_data`` at the end      flit and link message payload, qualified by its valid
``_msg`` at the end       sideband message payload, qualified by its valid
``prdata``                APB read data, qualified by ``pready``
``_wdata``, ``_rdata``    AXI data beats, qualified by their valid
``_tdata``                stream beats, qualified by ``tvalid``
========================  ==============================================================

``phy_tx_data`` of cd_lan is checked even though it matches, because the PHY takes a lane word every cycle and has no valid.

The script prints every port with its role (clock, reset, tied level, checked or skipped with the reason), then every X it sees, and ends in ``PASS gate <unit>`` or ``FAIL gate <unit>``. A missing tool, cell model or macro model, a synthesis that stops, a netlist that is not there or has no ports, an input that looks like a clock the testbench does not drive, a compile error and a time-out all fail the target.

The rows of cd_stm, cd_axs, cd_axm, cd_lan, cd_upk, cd_pck, cd_crd and cd_fec are from one pass over the current RTL. cd_stm and cd_axs were synthesized with ``make synth UNIT=<unit>`` and then checked with ``make gate``, which reused their netlists, and the other six were synthesized by ``make gate`` itself, three units at a time. The other rows are from earlier runs, in which cd_pwr, cd_sbd, cd_reg and cd_trn were synthesized with ``make synth UNIT=<unit>`` and cd_rtx by ``make gate``. The macros of cd_axs, cd_axm, cd_fec, cd_rtx, cd_stm and cd_upk ran on the models of ``rtl/common/models``. The cell counts of that pass are those of the synthesis report.

=========  ============  ===============  ==============================================  ======
Unit       Cells         Checked outputs  Skipped outputs                                 Result
=========  ============  ===============  ==============================================  ======
cd_pwr     4,132         19               ``pwr_sbd_msg``                                 pass
cd_sbd     5,210         13               ``sbd_trn_msg``, ``sbd_pwr_msg``,               pass
                                          ``sbd_reg_msg``
cd_reg     13,602        28               ``prdata``, ``reg_sbd_msg``                     pass
cd_crd     5,557         9                ``crd_pck_lm_data``                             pass
cd_trn     7,898         22               ``trn_sbd_msg``, ``trn_pck_wlm_data``           pass
cd_fec     35,338        10               ``fec_lan_data``, ``fec_rtx_data``              pass
cd_pck     37,087        24               ``pck_rtx_data``                                pass
cd_lan     62,194        11               ``lan_rtx_data``                                pass
cd_axs     44,787        29               ``s_axi_rdata``, ``axs_pck_rd_data``,           pass
                                          ``axs_pck_wr_data`` and its next-beat data
cd_axm     22,977        43               ``m_axi_wdata``, ``axm_pck_rsp_data``,          pass
                                          ``axm_pck_b_data`` and the next-beat data
cd_rtx     42,407        15               ``rtx_upk_data``, ``rtx_lan_data``              pass
cd_stm     44,355        32               ``m_axis_tdata``, ``m_flit_data``,              pass
                                          ``stm_pck_st_data``, ``stm_pck_raw_data``
                                          and the next-beat data
cd_upk     115,690       34               the message ``_data`` outputs                   pass
cd_top     413,794       63               ``s_axi_rdata``, ``m_axi_wdata``,               pass
                                          ``m_axis_tdata``, ``m_flit_data``, ``prdata``
=========  ============  ===============  ==============================================  ======

To see that the check does catch X, we ran the cd_crd testbench once with both resets held high from time zero. Seven of its nine checked outputs were X, as expected for flops that never see a reset.

Earlier runs of cd_axm, cd_stm and cd_rtx failed on narrow fields that stayed X behind a valid that was known and low: the AR, AW and W fields of cd_axm, the ``m_axis`` sideband of cd_stm, the count, last and length of the R and ST message builders, and the received credit fields of cd_rtx. Each of them is now reset or zeroed while its valid is low. Every unit passes on the RTL of this release.

The first cd_axs run failed on the R and B fields and on the count, last and length of ``axs_pck_wr``, the same kind of field. A later run, with the R and B fields zeroed but the AW numbers of the write table still in flops without reset, also had ``s_axi_bvalid``, ``axs_pwr_idle`` and ``axs_reg_slverr`` at X. We did not trace that X to its cell. The AW numbers were the only state without reset in front of the write drain's start condition, where each was masked by the busy bit of its tag, and the cell models do not always resolve such a mask. The flags that replaced them have a reset, and the run in the table passes.

``make gate UNIT=cd_top`` reuses the netlist of ``make synth`` and passes on the latest run, with 63 outputs known after reset, in 5 minutes and 4.8 GB. On the run before, ``phy_tx_data[547]`` (bit 3 of physical lane 17) was X in all four samples. The X came from the transmit beat register ``tx_beat_s1`` of cd_lan_tx, which had no reset. In that netlist the XOR of the beat word with the lane keystream was split into an ``AO21x1`` whose AND term took one gated copy of the beat word and one inverted copy. While ``lane_live`` is low both copies reduce to the same beat bit and its complement, and their product is 0 for any value of the beat, but Icarus gives X. We read it as X pessimism of the cell models and did not prove it. The register now resets to zero, which costs 512 flops with reset in place of plain ones, and the check passes.

Netlist in the top-level test
-----------------------------

The release also needs the synthesized netlist to pass one top-level test, which for us is ``bringup_x16`` followed by ``axi_basic``. ``make gate_top`` builds the top testbench of ``dv/tb`` in Verilator with a unit's netlist from ``make synth UNIT=<unit>`` in place of its RTL, in both dies, and runs the tests on it. Every other unit stays RTL. By default it takes every unit in turn, from the smallest, and ``UNIT`` names one or more units. Units joined by ``+`` go into one build together, which saves builds when the machine is busy (for example ``make gate_top UNIT=cd_pwr+cd_sbd``). ``UNIT=cd_top`` takes the netlist of the whole ``cd_top`` from ``make synth`` in both dies.

With FEC off, cd_fec, cd_rtx, cd_pck, cd_upk, cd_lan, cd_trn and cd_reg leave their FEC logic idle, so a group that holds any of them also runs ``axi_basic`` with ``+FEC``. ``TEST`` replaces the default tests, each written as ``name:seed`` with any plusargs after a further colon (for example ``TEST="bringup_x16 axi_basic:3:+FEC"``).

``scripts/gate_top.py`` writes every combinational cell of the netlist as an assign of its liberty function and every flop as an always block from its ``ff`` group, so Verilator gets about one variable per net and never sees the UDP tables of the cell models. The clock gates, which have a state table instead, become small latch modules, and the RAM macros take the models of ``rtl/common/models``. The bound checkers of the units under test are left out, because they read RTL signals that the netlist does not keep. The checkers of the other units and of the shared modules stay in. A unit netlist that is older than the RTL is synthesized again first. The tests run with ``+verilator+rand+reset+2``, as in ``make test``, so a flop without reset starts at a random value and not at zero.

The testbench build must not share the machine with another top-level build. The script can hold a lock file (``LOCK=<file>``) while it builds, and it stops a build whose processes together pass ``MAX_MEMORY`` GB (7 by default). Run it on a few cores of its own, for example::

   taskset -c 2-4 make gate_top UNIT=cd_axm+cd_fec+cd_pck+cd_rtx MAX_MEMORY=9

It prints the netlists it uses, the build time, the peak memory of the whole build and of its largest process, and then ``PASS gate_top`` or ``FAIL gate_top`` for every test with its run time and the first errors of a failing run.

Results on the RTL of this release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

cd_stm and cd_axs changed in this release, so both were synthesized again with ``make synth UNIT=<unit>``, the two runs side by side (1 min 47 s and 2 min 3 s, 0.46 GB each). cd_stm came to 44,355 cells with 339.9 ps of slack on ``lclk`` and cd_axs to 44,787 cells with 204.0 ps, with no failing endpoint. Their netlists then went into one build, with ``pair_stream_x16`` added for stream traffic through cd_stm::

   taskset -c 4-7 make gate_top UNIT=cd_stm+cd_axs TEST="bringup_x16 axi_basic axi_basic:3:+FEC pair_stream_x16:11" MAX_MEMORY=9

The build held a lock file shared with the other top-level builds of the machine, and it ran on four cores at a load average of about 20. Under ``/usr/bin/time`` the whole target took 26 min 20 s and 1,932 s of user CPU time.

==============  ===========  =========  ================  ====================  ======
Group           Cells a die  Build (s)  Whole build (GB)  Largest process (GB)  Result
==============  ===========  =========  ================  ====================  ======
cd_stm, cd_axs  88,982       1,508      4.78              2.44                  pass
==============  ===========  =========  ================  ====================  ======

=============================  ======  =========  =======
Test                           Result  Simulated  Run (s)
=============================  ======  =========  =======
``bringup_x16`` seed 1         pass    28 us      15
``axi_basic`` seed 1           pass    29 us      16
``axi_basic`` seed 3 ``+FEC``  pass    29 us      16
``pair_stream_x16`` seed 11    pass    36 us      21
=============================  ======  =========  =======

``pair_stream_x16`` delivered all 4,096 of its stream beats, with no NAK or replay in either direction. As in the runs below, the ``+FEC`` run has a bit error rate of 0. The groups of cd_pwr, cd_trn, cd_reg and cd_sbd and of cd_rtx and cd_axm were built on this RTL in earlier runs, and their figures are in the results table of the README.

The latest runs took the netlists of the units that changed last. Each was run with ``make gate_top`` on four cores beside a layout, from the netlists that the target synthesized itself.

====================================  =========  ================  ===================================================  =======
Group                                 Build (s)  Whole build (GB)  Tests                                                Result
====================================  =========  ================  ===================================================  =======
cd_pwr, cd_trn, cd_sbd, cd_reg,       1,205      6.36              ``bringup_x16``, ``axi_basic``, ``axi_basic`` seed   pass
cd_fec                                                             3 ``+FEC``, ``fec_ber`` seed 1 ``+BER=1e-4``
cd_pck                                1,010      6.33              ``bringup_x16``, ``axi_basic``, ``axi_basic`` seed   pass
                                                                   3 ``+FEC``, ``rd_throughput`` seed 1
cd_upk                                672        7.12              none, the build stopped at ``MAX_MEMORY=7``          fail
====================================  =========  ================  ===================================================  =======

The netlists came to 4,292 cells for cd_pwr, 8,026 for cd_trn, 6,714 for cd_sbd, 14,213 for cd_reg, 34,932 for cd_fec, 38,703 for cd_pck and 120,774 for cd_upk.

Results on release 1.1
~~~~~~~~~~~~~~~~~~~~~~

Every netlist was made again with ``make synth UNIT=<unit>`` on the 1.1 RTL, one or two units at a time on five cores shared with top-level builds. Every unit meets 480 MHz with no failing endpoint. The cell counts below are those of the synthesis report, macros included. ``gate_top`` counts standard cells only, so it prints a few less for units with macros. Each run took under 4 minutes, except cd_upk (22 min 20 s, 0.75 GB).

========  =======  ===========  ========  =======  ===========
Unit      Cells    Slack (ps)   Unit      Cells    Slack (ps)
========  =======  ===========  ========  =======  ===========
cd_pwr    4,346    649.5        cd_fec    35,338   394.5
cd_sbd    5,210    642.5        cd_pck    37,087   360.4
cd_crd    5,557    281.7        cd_rtx    43,145   334.0
cd_trn    7,913    875.2        cd_stm    42,943   274.3
cd_reg    13,970   200.2        cd_axs    45,314   378.5
cd_axm    23,068   161.0        cd_lan    61,278   364.2
                                cd_upk    115,165  13.0
========  =======  ===========  ========  =======  ===========

The slack is on ``lclk``. Two units differ from the 1.1 figures under Synthesis results. cd_lan (61,278 cells against 61,523) has two later changes in cd_lan_rx. cd_reg (13,970 cells and 200.2 ps against 13,952 and 250.2 ps) has no later change of its own beyond the 1.1 ``CD_ID`` value, and we did not look further.

The groups were run one at a time, each as ``make gate_top UNIT=<group> MAX_MEMORY=<GB>`` in a build slot of three cores, beside a layout and other top-level builds. Every test is seed 1.

======================================  ===========  =========  ================  ====================  =======
Group                                   Cells a die  Build (s)  Whole build (GB)  Largest process (GB)  Result
======================================  ===========  =========  ================  ====================  =======
cd_axm, cd_fec, cd_pck, cd_rtx          138,583      1,953      6.41              3.42                  pass
cd_upk                                  115,135      1,077      6.45              3.30                  pass
cd_stm, cd_axs, cd_lan                  149,375      2,504      6.94              3.55                  pass
cd_pwr, cd_trn, cd_reg, cd_crd, cd_sbd  36,996       1,059      5.94              2.80                  pass
cd_upk, cd_lan (latest RTL)             177,854      918        6.27              3.81                  pass
======================================  ===========  =========  ================  ====================  =======

==============================  ==================  ======  =========  =======
Group                           Test                Result  Simulated  Run (s)
==============================  ==================  ======  =========  =======
cd_axm, cd_fec, cd_pck, cd_rtx  ``bringup_x16``     pass    28 us      16
                                ``axi_basic``       pass    29 us      15
                                ``axi_basic +FEC``  pass    29 us      13
cd_upk                          ``bringup_x16``     pass    28 us      14
                                ``axi_basic``       pass    29 us      13
                                ``axi_basic +FEC``  pass    29 us      14
cd_stm, cd_axs, cd_lan          ``bringup_x16``     pass    28 us      13
                                ``axi_basic``       pass    29 us      12
                                ``axi_basic +FEC``  pass    29 us      14
cd_pwr, cd_trn, cd_reg,         ``bringup_x16``     pass    28 us      13
cd_crd, cd_sbd                  ``axi_basic``       pass    29 us      13
                                ``axi_basic +FEC``  pass    29 us      13
cd_upk, cd_lan (latest RTL)     ``bringup_x16``     pass    28 us      13
                                ``axi_basic``       pass    29 us      13
                                ``axi_basic +FEC``  pass    29 us      13
==============================  ==================  ======  =========  =======

The cells a die are the standard cells that ``gate_top`` counts, and the build time runs from the start of Verilator to the linked binary. Simulated is the testbench time at ``$finish``, and the run time is wall time. The ``+FEC`` run of ``axi_basic`` has a bit error rate of 0, so it runs the FEC encoding and decoding of the netlists on a clean link, and the correction of cd_fec is never used. Note that no netlist group was run with lane errors.

The last group was run after the changes to cd_upk and cd_lan had been merged, which do not touch its units. Its first build (1,059 s) stopped after linking on a fault of the script, which still expected two values from the test runner where it now returns three. The run after the fix passed, and its build took 262 s and 3.20 GB because ccache held the objects of the first. The netlists of cd_upk and cd_lan in the other groups are from before the fill count copy of the cd_upk parser and the receive phase change and split of cd_lan, so the two were synthesized again from the latest RTL (115,660 and 62,194 cells) and run together as a fifth group, which passes.

On the 1.0.1 RTL, ``make gate_top UNIT=cd_pwr`` and ``UNIT=cd_trn`` passed ``bringup_x16`` and ``axi_basic`` with that unit's netlist in both dies, after builds of 524 s (6.11 GB) and 338 s (6.90 GB).

The whole ``cd_top`` netlist in both dies (about 830,000 cells) did not finish building within an hour at 7 GB, so it was not tried again. Die A as netlist against die B in RTL would need a testbench with two different tops, and at 413,794 cells it is half of the build that did not finish, so we went to the unit form.

Memory of the testbench build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL testbench of ``dv/tb`` was built as CI builds it, with ``make test TEST=bringup_x16 SEED=1``, once with coverage (the default, as in CI) and once with ``COVERAGE=0``. Each build ran from an empty build folder and an empty ccache, on the three cores of a build slot (``-j 3``), under ``/usr/bin/time -v`` and a sampler that adds up the resident memory of the whole process tree every second. The machine was shared with a layout, two other testbench builds and unit tests throughout, so the times are long.

============  =============  =======  ============  ===============  =================  ===============
Build         Verilator (s)  C++ (s)  Total         CPU, user+sys    Peak, whole build  Largest process
============  =============  =======  ============  ===============  =================  ===============
coverage      167            651      14 min 3 s    1,609 s          4.85 GB            2.28 GB
no coverage   179            990      19 min 53 s   1,593 s          4.81 GB            2.27 GB
============  =============  =======  ============  ===============  =================  ===============

Both builds stay well under 8 GB on three cores. Coverage costs almost nothing in CPU time, and the longer C++ step without it came from a busier machine. The largest process is Verilator itself, which holds about 2.2 GB while it runs the C++ make. The C++ peak then grows with the number of compilers, which ``scripts/run_tests.py`` used to set to the number of cores it may use, and an unpinned run on eight cores was not measured because the machine did not have the memory free. Instead we compiled the seven generated files over 8 MB one at a time with ``/usr/bin/time -v``. They are all testbench parts compiled at ``-O0``, and each takes 1.0 to 1.6 GB (1.58, 1.44, 1.11, 1.06, 1.04, 1.04 and 1.04 GB), while the largest design part (1.0 MB at ``-O1``) takes 0.29 GB. Eight compilers that met the largest files together would pass 8 GB, so the top build now runs at most four compilers. Its worst case is then 2.2 GB plus the four largest files, 7.4 GB, and builds on three cores, like the two above, are unchanged. The generated code is the same, so simulation speed does not change.

Layout
------

Every layout is signed off by ``syn/signoff.tcl`` on the routed design, with propagated clocks and the parasitics that OpenRCX extracted (``6_final.spef``). The check is described under Running the flow. The layouts in the table below were run with that check on the release RTL, one at a time with ``make pnr UNIT=<unit>`` or ``make pnr UNIT=<unit> SUB=<block>`` and ``NUM_CORES=2``, beside testbench builds and synthesis runs of other work. The run time is wall time and the peak memory is that of the largest process (``/usr/bin/time``).

=======================  ==========  ==========  =================  ==========  ===============
Check                    cd_crd      cd_upk_bq   cd_upk_rdr_single  cd_upk_rdr  cd_upk_rdr_hdr
=======================  ==========  ==========  =================  ==========  ===============
cells after synthesis    5,557       1,960       7,594              10,729      11,965
routed nets              6,247       3,713       7,623              10,733      12,193
unrouted nets            0           0           0                  0           0
router DRC violations    0           0           0                  0           0
setup slack, WC (ps)     84.1        228.1       1.4                7.5         4.3
hold slack, WC (ps)      50.8        94.5        94.1               93.5        104.4
recovery slack, WC (ps)  1,113.6     1,312.0     1,378.0            1,376.8     1,313.8
removal slack, WC (ps)   47.4        59.8        66.3               61.4        41.7
setup slack, BC (ps)     522.0       872.2       57.7               59.3        58.7
hold slack, BC (ps)      41.1        18.8        40.4               41.7        44.4
recovery slack, BC (ps)  1,274.6     1,395.1     1,422.8            1,421.9     1,394.0
removal slack, BC (ps)   53.3        51.5        51.6               47.2        42.3
cell area (um2)          748         1,701       1,137              1,606       1,836
utilization              43 percent  27 percent  40 percent         41 percent  42 percent
run time                 15 min      29 min      34 min             52 min      52 min
peak memory              3.0 GB      3.2 GB      3.4 GB             4.6 GB      9.5 GB
result                   PASS        PASS        PASS               PASS        PASS
=======================  ==========  ==========  =================  ==========  ===============

The worst WC setup path of cd_crd ends at ``crd_rtx_reclaim``, with 84.1 ps against 281.7 ps after synthesis, which has ideal clocks and no wires. cd_crd has no RTL change in this release. The B queue of cd_upk now runs under the split budget of its B slot inputs. Its worst WC setup path ends at the write data of a RAM tile (228.1 ps), and its BC hold slack of 18.8 ps, at the read enable of a tile, is the smallest of these runs. Detailed routing held 28 violations through two passes before the seventh pass cleared them. The cell area of the B queue includes its six RAM tiles.

``cd_upk_rdr_single`` is the first reader laid out under ``syn/cd_upk_budget.sdc``. It passes with 1.4 ps of WC setup slack at ``rdr_free``, the path of two gates from the consumer's ready, which arrives at the unit's 625 ps, to the output that the buffer takes at its split of 730 ps. Synthesis left 28.2 ps on that path, so the layout has almost no room there. ``cd_upk_rdr`` passes with 7.5 ps at WC, at its output beat register ``rdr_out_last``, against 35.2 ps after synthesis, in 52 min and 4.6 GB, far below the 12.6 GB of its earlier layout. ``cd_upk_rdr_hdr`` passes with 4.3 ps at WC, again at ``rdr_free``, in 52 min with a peak of 9.5 GB. ``cd_lan_rx``, the parser and the buffer have no layout under the corrected check.

The units whose RTL changed for this release, and the blocks that had no layout under the corrected check, are being laid out again with it, one block at a time with ``NUM_CORES=4`` on four cores of their own while testbench builds, netlist checks and unit tests shared the other four (load average 10 to 33 on eight cores). Slack is in ps, and every run below routed with no unrouted net and no router DRC violation. cd_pwr, cd_trn and cd_fec are of their latest RTL, cd_fec with the drain of held windows at a data-mode exit, cd_pwr with the port valids crossing to ``aclk`` without an ``lclk`` flop, and cd_trn with the request it sends when it adopts a newer epoch in REQ, the step timer restarted at every entry to step 1 and the restart of a kept TRAIN at a loss in SLEEP or during a wake. cd_sbd is of its latest RTL, with the ACK notice of a TRAIN_REQ and the ACK hold of dropped training frames. cd_reg is of its latest RTL, with TRAIN and DISABLE held for the gated core clock, and cd_stm_rx and ``cd_axs_rd`` are of RTL that has not changed since their runs. The BC hold slack of ``cd_axs_rd``, 11.9 ps at the read enable of a RAM tile of its ID table, is the smallest of these runs.

==============  ======  ======  =====  =====  =====  =====  =====  =====  =====  =====  ======  =====  ========  =======  ======
Block           Cells   Nets    Setup  Hold   Rec.   Rem.   Setup  Hold   Rec.   Rem.   Area    Util.  Run time  Peak     Result
                                WC     WC     WC     WC     BC     BC     BC     BC     (um2)   (%)
==============  ======  ======  =====  =====  =====  =====  =====  =====  =====  =====  ======  =====  ========  =======  ======
cd_pwr          4,292   5,288   409.5  52.8   1,013  35.7   744.5  29.3   1,233  41.9   675     34     15 min    3.1 GB   PASS
cd_sbd          6,714   7,370   593.2  42.3   1,228  28.1   722.1  27.6   1,353  35.2   1,064   43     11 min    3.4 GB   PASS
cd_reg          14,213  17,874  15.7   31.7   1,272  24.2   459.9  16.6   1,438  34.6   2,546   45     25 min    6.5 GB   PASS
cd_rtx_tx       17,808  20,525  171.7  60.3   1,150  45.3   462.4  14.4   1,317  46.2   5,218   42     29 min    8.4 GB   PASS
cd_rtx_rx       25,628  27,195  276.2  55.2   1,246  30.6   482.1  31.3   1,346  34.6   4,162   42     41 min    9.4 GB   PASS
cd_stm_rx       25,034  24,964  552.5  80.6   990    51.2   1,015  47.5   1,231  49.4   3,660   42     74 min    8.9 GB   PASS
cd_axs_rd       17,901  20,640  282.1  38.9   795    117.3  662.6  11.9   1,122  91.6   5,024   42     55 min    8.5 GB   PASS
cd_fec          34,944  38,101  207.0  53.8   978    40.5   492.7  17.9   1,226  41.5   5,899   42     87 min    12.9 GB  PASS
cd_trn          8,026   8,666   515.8  46.0   963    60.3   1,027  35.8   1,222  53.7   968     42     16 min    3.7 GB   PASS
cd_lan_tx       20,079  22,694  321.9  74.4   869    44.8   570.6  38.4   1,166  48.1   2,679   43     45 min    8.4 GB   PASS
cd_lan_rx       17,348  19,866  276.8  43.3   877    47.3   848.8  14.9   1,174  52.7   2,992   44     25 min    7.2 GB   PASS
cd_lan_rx_map   27,010  29,082  487.5  40.0   868    44.0   666.6  29.8   1,163  48.5   3,338   42     45 min    9.1 GB   PASS
cd_upk_prs      37,734  39,644  -45.9  27.6   1,112  41.8   65.1   34.9   1,269  44.1   5,905   44     88 min    14.8 GB  FAIL
cd_axs_wr       27,590  41,269  65.0   77.6   524    183.7  582.1  -17.6  937    131.4  12,288  43     78 min    14.9 GB  FAIL
cd_stm_raw      2,333   16,637  533.0  65.1   1,138  55.3   707.0  18.0   1,291  55.0   6,359   41     39 min    7.6 GB   PASS
cd_stm_tx       16,654  26,398  74.5   66.8   656    49.0   443.3  5.1    1,057  47.2   8,649   38     52 min    11.3 GB  PASS
==============  ======  ======  =====  =====  =====  =====  =====  =====  =====  =====  ======  =====  ========  =======  ======

cd_pwr is the first unit with both clocks laid out under the bound on the lclk-aclk crossings (a ``set_max_delay -ignore_clock_latency`` of one lclk period in ``syn/constraint.sdc``). The crossing paths are data checks there, so they are inside the setup and hold figures, and its worst WC setup path ends in the width policy (``u_wpol.wpol_x8_s1``). The worst BC hold slack of ``cd_rtx_tx``, 14.4 ps, is at the write data of a replay RAM tile. ``cd_rtx_rx`` ends its WC setup at ``rx_prev_beat`` and has the smallest removal slack of these runs, 17.8 ps at WC on ``rx_hdr_v``. cd_reg has the smallest WC setup slack of the passing runs, 15.7 ps at ``prdata[15]``, an APB read data output under its port budget, and its smallest removal slack, 24.2 ps at WC, is at the TRAIN hold flop that the link reset clears.

The three blocks of cd_lan have RTL that this release leaves unchanged. ``cd_lan_rx`` has the smallest BC hold slack of them, 14.9 ps. Four other blocks failed in the flow with the same command. ``cd_stm_tx`` (18 percent) and ``cd_stm_raw`` (15 percent) placed and routed globally, and their detailed routing was killed for memory while top-level builds shared the machine: ``cd_stm_tx`` at 20.1 GB in its second iteration after 5,719 violations in the first, ``cd_stm_raw`` at 14.8 GB in its first. Their RAM tiles draw many wires into a few channels, so they need a tiled floorplan rather than a lower utilization. ``cd_upk_buf`` ended global routing with congestion (GRT-0116) at 40 percent, and ``cd_axs_wr`` failed detailed placement (DPL-0036). The cd_upk parser routed cleanly and misses WC setup by 45.9 ps at ``prs_wq_data[7]``, an output to the buffer under the split budget of ``syn/cd_upk_budget.sdc``, where synthesis had left 27.3 ps. ``make pnr`` now floorplans a block again when ``syn/config.mk`` is newer than its floorplan, because the flow's own rules do not depend on the configuration.

``cd_axs_wr`` stopped in the legalization that follows clock tree synthesis. Macro placement stands its 54 RAM tiles in bands along the edges of the core, up to three tiles deep, with the 2 um halos of neighbouring tiles touching, so no cell can be placed anywhere in a band. Clock tree synthesis puts the leaf buffer of each tile, and a dummy load where a leaf drives too little, at the tile's clock pin, which is inside a band. In the top right corner the tiles and their halos fill 37 by 32 um up to the core's corner, from x = 132.6 um and y = 137.6 um. There the leaf buffer of data RAM tile 1 of ``u_stage.u_seg`` took the one free site in reach, 27.2 um away, and its dummy load ``clkload2`` (a ``CKINVDCx20``, 38 sites wide) found none (``DPL-0034``, ``DPL-0036``). The legalizer's reach is 500 sites and 100 rows, 27 um each way. The flow's CTS step calls the legalizer without options, so the reach cannot be set from the configuration, and ``syn/config.mk`` builds this block's clock tree without dummy loads instead.

We ran the flow's CTS step by hand on the placement of the failing run, on two cores. Both legalizations pass with no failure. The tree has 28 leaf buffers for the 108 clock pins of the tiles and 219 for the 4,018 registers. Timing repair then inserted 3,593 hold buffers at 677 endpoints, which brings the block to 43 percent utilization, in 2 min 24 s with 0.84 GB at the peak. Note that the leaf buffers of the tiles still land inside the bands and are legalized far from their tiles. ``clkbuf_leaf_27_lclk`` moved 143.9 um, from the bottom left corner along the bottom row, and OpenSTA estimates 218 ps of skew on the tree after that legalization. A tile arrangement that leaves rows beside the clock pin of every tile would remove both, and we have not tried one for this block.

The routed parser failed WC setup at 2,136 endpoints, and all but five are outputs to the buffer: 1,726 bits of ``prs_stg_data`` (worst -24.0 ps), 394 of ``prs_wq_data`` (-45.9 ps), ``prs_wq_valid`` (-27.7 ps), three of ``prs_wq_class`` (-27.4 ps), four of ``prs_pend_zero`` (-10.4 ps) and three of ``prs_stg_fill`` (-6.3 ps). Each pin is placed close to the gate that drives it, except on ``prs_wq_class``, which runs 33 um from its last gate through two buffers. ``prs_stg_data`` comes straight from a flop, and its arrival of 174 ps is the flop's clock-to-output time (116.5 ps), the output buffer that the flow places on every port (44.3 ps), and a clock that reaches the launching flop 12.5 ps after the reference register of the port delays. The write queue outputs pass through the read select, and the read pointer reaches the select of 512 data bits through a tree of placement buffers that takes 198 ps, where synthesis has a single ``BUFx2``. The earlier splits were set from the synthesized netlist, which has none of this.

The six splits therefore now come from this layout (see Port budgets between the sub-blocks). We timed the routed database again under them, with the checks of ``syn/signoff.tcl`` and the unit SDC read in place of the flow's copy of the constraints. Every output to the buffer then meets its budget at WC, ``prs_wq_class`` by 2.6 ps and the others by 22.3 to 29.6 ps, and the BC setup slack is 115.1 ps. The WC setup slack is still -2.7 ps, at five flops of the write queue and the staging row reached from ``prs_fec_on``, which keeps the unit's 625 ps. Hold, recovery and removal do not change. The parser has not been laid out again under the new splits.

The second layout of ``cd_axs_wr``, with the clock tree built without dummy loads, passed clock tree synthesis and routed with no DRC violation and 65.0 ps of WC setup slack, but it fails BC hold by 17.6 ps at the write data of one side RAM tile of ``u_stage.u_seg``. The five worst endpoints, -14.3 to -17.6 ps, all sit on that tile, whose clock leaf buffer was legalized away from it, as the CTS run by hand had shown. That is the second attempt for this block, and the miss is listed in the README. ``cd_rtx_tx`` was laid out again on unchanged RTL with the same figures, so that ``make routed UNIT=cd_rtx`` could time the unit from both routed halves of the latest RTL: 784.4 ps of setup and 127.0 ps of hold slack at WC and 54.0 ps of hold slack at BC.

``cd_stm_raw`` with the tile columns of ``syn/tile_columns.tcl`` routed in full with no DRC violation in 27 minutes and 7.2 GB, against a first detailed-routing iteration killed at 14.8 GB with the tiles placed by the macro placer. It fails BC hold by 11.9 ps at the write data of one RAM tile of its receive queue, reached from the block's inputs, with five endpoints between -6.2 and -11.9 ps, and meets everything else with 517.2 ps of WC setup slack. Like ``cd_axs_wr``, it misses hold only at the fast corner and only at RAM tile pins.

The flow repairs hold at both corners, at the clock tree and after global routing, but only up to zero slack on estimated wires, and nothing repairs after detailed routing. In a small block of two ``fakeregfile_32x46`` tiles, written from its ports and from flops, run through the same flow and the checks of ``syn/signoff.tcl``, the extracted wires sped up the register clock from 100.5 to 82.8 ps and the write data from 13.6 to 8.4 ps, but the clock of a tile only from 115.8 to 101.0 ps, because its 25 fF clock pins dominate that net. The BC hold slack at the tile pins fell from 0.3 ps after global routing to -8.4 ps at sign-off. With a hold margin of 10 and 15 ps it still ended at -2.8 and -0.7 ps, and with 20 ps it passed with 10.6 ps, with no change of WC setup. ``syn/config.mk`` therefore repairs hold in ``cd_axs_wr`` and ``cd_stm_raw`` to 20 ps. ``cd_stm_raw`` laid out again with it passes, with 18.0 ps of BC hold slack at the write data of a transmit RAM tile and 533.0 ps of WC setup slack, in 39 min with a peak of 7.6 GB. ``cd_axs_wr`` laid out with it took 5,192 hold buffers for 877 endpoints at clock tree synthesis, and global routing ended with a total overflow of 73 after its 30 extra iterations, at 25.2 percent use of the routing resources, in single tracks spread over the die (``GRT-0116``, 33 min in all). The margin applies to every hold path of the block, not only those at the tiles, and the earlier layout without it had routed with no overflow. ``syn/config.mk`` now passes ``-allow_congestion`` to global routing for this block, so that detailed routing gets the chance to clear the overflow, while sign-off still takes no router DRC violation. That layout has not been run.

``cd_stm_tx`` with the same tile columns passed in 52 minutes and 11.3 GB, against a second detailed-routing iteration killed at 20.1 GB before, with 74.5 ps of WC setup slack at ``s_axis_tready`` and 5.1 ps of BC hold slack at the write data of a side RAM tile.

The write queue class is the tightest path of cd_upk. It leaves the parser through the read select, runs through the buffer's take to ``buf_in_cnt`` and on into the reader's count in the same cycle, so it crosses two block boundaries and pays for port buffers and clock skew at both. The buffer keeps 7.4 ps of it after synthesis, and the layouts of the parser and the readers lost 21 to 101 ps of their synthesis slack on their worst paths, so the buffer's own layout is not expected to close this path.

The layout of ``cd_upk_buf`` at 30 percent with its tiles in rows did not close. Timing repair after global routing left -83.5 ps of WC setup slack at 2,560 endpoints, all ``buf_in_data`` outputs to the readers (worst ``buf_in_data[268]``). Detailed routing began with 11,143 violations and the kernel killed it for memory in its first optimization pass, at 13.6 GB, while top-level builds shared the machine (1 h 49 min in all). That is the second attempt for this block, after the overflow at 40 percent, and the miss is listed in the README.

The second layout of ``cd_upk_prs`` ran after the parser took the usable slot count of a beat into its input register, which leaves the FEC mode input only a flop to reach (37,156 cells, 54.0 ps of synthesis slack). It routed all 37,715 nets with no DRC violation at 42 percent (5,610 um2) in 2 h 9 min with a peak of 14.9 GB, the detailed router needing five iterations (27,464 violations in the first, 300 in the fourth). It meets WC hold (20.8 ps), BC setup (109.0 ps) and BC hold (29.9 ps), and fails WC setup by 16.4 ps at ``prs_wq_data[223]``. The five worst endpoints, -9.4 to -16.4 ps, all start at the write queue's read pointer ``wq_rd_ptr_q[1]`` and end at the data outputs that ``syn/cd_upk_budget.sdc`` splits at 570 ps. That is the second attempt under the corrected check, and the miss is listed in the README.

``cd_upk_buf`` (22,570 cells at 40 percent, a die of 146 um) ended global routing with a total overflow of 16,121 after 30 extra iterations, 9,265 of it on M6 and 3,256 on M4, at 46.8 percent use of the routing resources (``GRT-0116``). The overflow was mostly horizontal, and 99 percent of it lay within 45 um of the west edge. Macro placement had stood eight of the 24 RAM tiles there in two columns of four, both mirrored so that their pins face east, and the pins of the outer column faced the back of the inner one 4 um away. The I/O placer then put 1,802 of the block's 5,727 ports on the west edge, on M4. A tile blocks M1 to M4 over its whole area, so the wires of those ports and of the outer column had to climb over the inner column, and M6 took most of the overflow. Along the south and north edges the ports are on M5, which passes over the tiles.

``syn/cd_upk_buf_macros.tcl`` now places the tiles itself, through ``MACRO_PLACEMENT_TCL``. Twelve stand in a row along the south edge and twelve along the north edge, the three tiles of each column of the RAM side by side, with the gap between tiles on the pin side of each. Every pin of a tile is on its west edge, and the clock pins are near its north end, 25.7 um from its south end. The north row is mirrored top to bottom so that those pins face the core. A first try with both rows unmirrored stopped in the legalization after clock tree synthesis, because the leaf buffer of a north tile (``clkbuf_leaf_0_lclk``), placed at its clock pin, lay about 30 um from the nearest row (``DPL-0036``).

At 40 percent the gaps come to 3.6 um. With the mirrored north row the block passed clock tree synthesis and both legalizations (88 hold buffers, 7 min 32 s, 0.79 GB on two cores). Global routing then still overflowed, but far less and in a different way: 2,859 after 5 extra iterations and 2,211 after 10, almost all of it vertical, in the gaps between the tiles and just in front of the north row. The first run had 15,206 after 15 iterations and 16,149 after 30, so the overflow does not shrink in the later iterations, and we stopped that run after 14 of them. ``syn/config.mk`` therefore gives the block 30 percent utilization with the same script, which makes the die 168.3 um and the gaps 5.5 um. We ran the flow's steps by hand from the floorplan on two cores. Placement, clock tree synthesis and both of its legalizations pass (378 hold buffers, 12 min 7 s for the CTS step), and global routing ends with no overflow on any layer after 4 extra iterations, in 48 s after 5 min 17 s of pin access, with a peak of 1.5 GB.

=====  =========  =======  ========
Layer  Resource   Demand   Use (%)
=====  =========  =======  ========
M2     635,559    122,028  19.2
M3     778,436    191,039  24.5
M4     604,706    57,672   9.5
M5     637,845    126,090  19.8
M6     459,938    62,973   13.7
M7     520,674    79,260   15.2
Total  3,637,158  639,062  17.6
=====  =========  =======  ========

We stopped that run in the timing repair after global routing, so the block has no detailed route yet.

Every run ends clock tree synthesis with setup violations at the ``buf_in_data`` outputs, which the readers take at 900 ps under ``syn/cd_upk_budget.sdc``. Timing repair left -43.2 ps on 1,733 endpoints in the first run, -65.9 ps on 1,894 endpoints with the tile rows at 40 percent and -15.7 ps on 218 endpoints at 30 percent. After global routing the repair started from -56.3 ps on 2,350 endpoints, so the block is likely to fail the setup check once it routes.

Units assembled from routed blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit that is laid out by sub-blocks is timed as a whole by ``make routed UNIT=<unit>``. The step synthesizes the unit top with its blocks as black boxes, as the assemble step does, and OpenSTA links that glue with each block's routed netlist (``6_final.v``) and reads each block's parasitics (``6_final.spef``) onto its instance. The blocks come from ``results/asap7/<block>/base`` under ``PNR`` (``build/pnr`` unless given), and the step writes only to ``build/routed``. With ``SPEF=0`` it takes the synthesized netlists (``1_2_yosys.v``) from the same place and reads no parasitics, which checks the step before the layouts exist.

The unit SDC is read with propagated clocks, and the liberty files of both corners are loaded. Each block keeps the clock tree of its own layout, and the unit's clock port reaches the clock pin of every block and every glue register at the same time, which is what each block assumed in its own layout. The nets between the blocks and the glue cells have no parasitics. Note that the glue registers have no clock tree. A path between a glue register and a block therefore sees the block's insertion delay as skew, which makes setup into the glue and hold out of the glue pessimistic, and the other two checks optimistic by the same amount. The step prints the earliest and latest clock arrival at the registers of each block so that this can be judged.

We check only paths from a register to a register that pass through a pin of a block, so paths between two blocks and between a block and the glue. A path from or to a port of the unit is checked in the layout of its block, against the unit's port delays. The check is the one of the layout (see Running the flow), run on these paths at WC and at BC. Any negative slack fails the unit, and so does a corner with no constrained data path. The step also prints the worst setup and hold path across a boundary at each corner, with its start and end, and the WC setup path in full. It ends in ``PASS routed <unit>`` or ``FAIL routed <unit>`` with the reasons.

A module can stand for several blocks, as the reader of cd_upk does for ``cd_upk_rdr``, ``cd_upk_rdr_single`` and ``cd_upk_rdr_hdr``. The glue keeps that module as one black box, and Yosys writes each of its instances with the parameters it has in the unit. The step links every instance to the block of ``syn/blocks.txt`` whose parameters it has, so in cd_upk ``g_rdr[0].u_rdr`` (RD) becomes ``cd_upk_rdr_single``, ``g_rdr[2]`` and ``g_rdr[4]`` (RSP and RAW) become ``cd_upk_rdr_hdr`` and the other two ``cd_upk_rdr``. An instance that matches no block or more than one stops the run, and so does a block with no instance. The step prints each block with its instance and the number of pins it was linked with. The assemble step still cannot take cd_upk.

Every unit with blocks passes ``make routed UNIT=<unit> SPEF=0`` on the blocks of ``make synth UNIT=<unit> SUB=<block>``. There is no clock tree and no wire in these runs, and the slack is in ps.

==========  ========  =======  ========  =======  ==============================================================
Unit        WC setup  WC hold  BC setup  BC hold  Worst WC setup path
==========  ========  =======  ========  =======  ==============================================================
cd_rtx      877.5     100.5    1,507.6   46.2     ``u_rx`` ``rx_hdr_v`` to ``u_tx`` ``tx_lm_settle``
cd_axs      958.8     169.1    1,552.3   85.2     glue ``axs_err_mode`` to the read address of a slot RAM tile
                                                  of the ``u_wr`` builder
cd_stm      548.9     162.6    1,403.5   75.0     glue ``stm_flush`` to the write address of a slot RAM tile of
                                                  the ``u_raw`` builder
cd_lan      1,141.8   70.6     1,633.6   32.6     ``u_rx_map`` ``rx_active`` to ``u_rx`` ``ds_skew_min``
cd_upk      152.3     83.6     1,165.0   15.1     ``u_prs`` ``wq_rd_ptr_q`` through ``u_buf`` to ``g_rdr[1]``
                                                  (WR) ``rdr_out_last``
==========  ========  =======  ========  =======  ==============================================================

No path across a boundary has a recovery or removal check in these units, because every block takes its reset straight from a reset port of the unit.

The blocks of cd_upk were synthesized against the port splits of ``syn/cd_upk_budget.sdc``, and each of them closes there by 7.4 to 57.3 ps (the buffer, readers and parser). Assembled, the unit needs no splits, because a path between two blocks only has to meet the period as a whole. Its worst path starts at the write queue read pointer of the parser, passes through the buffer's combinational take into the WR reader's input and ends at ``rdr_out_last``. It leaves the parser on ``prs_wq_class`` at 310.4 ps and the buffer on ``buf_in_cnt`` at 807.3 ps, inside their splits of 370 and 880 ps, and it has 152.3 ps to spare at WC. The smallest hold slack, 15.1 ps at BC, is on a flop-to-flop path from the parser's ``prs_b_data`` register to the write data of a B queue RAM tile. As in cd_rtx, the clock trees of the two layouts must reach those registers within about that much of each other.

cd_rtx is the first unit timed from its routed blocks with their parasitics (``make routed UNIT=cd_rtx PNR=<folder of the two layouts above>``). It passes with 813.6 ps of setup and 95.0 ps of hold slack at WC and 1,504.2 and 36.6 ps at BC, on the same paths as without parasitics: ``u_rx`` ``rx_hdr_v`` to ``u_tx`` ``tx_lm_settle`` for setup and ``rx_nak_req`` to ``tx_nak_owed`` for hold. The two separately built clock trees therefore meet the hold margin noted below. No other unit has all its blocks laid out under the current check.

Before the receiver was laid out, to try the parasitics path, we ran the step on a copied folder with the routed ``cd_rtx_tx`` (``6_final.v`` and ``6_final.spef`` of ``make pnr UNIT=cd_rtx SUB=cd_rtx_tx``) and the synthesized receiver with an empty parasitics file. OpenSTA read both and placed the transmitter's parasitics on ``u_tx`` without a warning, and the transmitter's registers see the clock 111.7 to 241.3 ps after the unit's clock port. The receiver had no clock tree in that run, so its failing hold (-105.8 ps at WC, from ``rx_nak_req`` to ``tx_nak_owed``) says nothing about the unit. It does show what to watch for. Without clock trees the worst hold slack across the boundary is 100.5 ps at WC and 46.2 ps at BC, on flop-to-flop paths from the receiver into the transmitter such as ``rx_nak_req`` to ``tx_nak_owed``. The two blocks' trees are built separately, each against its own port budgets, so the unit passes hold only if the trees reach those flops within about that much of each other.

Earlier layouts
~~~~~~~~~~~~~~~

Every layout in the rest of this section was signed off with an earlier version of ``syn/signoff.tcl``. That version took the first path of an unsorted ``find_timing_paths``, which is the worst path of the first path group, and OpenSTA puts the asynchronous group first. The figures it printed as setup and hold slack are therefore the worst recovery and removal slack of the reset tree, not the slack of the data paths. cd_crd shows it: its new layout gives exactly the earlier "setup" and "hold" figures as recovery and removal, and a WC setup slack of 84.1 ps. The tables below call those rows "first max path" and "first min path". None of these layouts has been checked again, except cd_crd and ``cd_upk_bq``, which were laid out again (above). They show that each block is routed with no unrouted net and no router DRC violation, but not that it meets timing.

The layouts of the 1.1 RTL were run one at a time with ``make pnr UNIT=<unit>`` or ``make pnr UNIT=cd_upk SUB=<block>`` and ``NUM_CORES=3``, pinned to three cores of their own while testbench builds, unit tests and a two-core ``.ci/run`` used the rest of the machine. The peak memory is that of the largest process (``/usr/bin/time``).

=========================  ==========  ==========  ==========  ==========  ===========  ===========  ==================
Check                      cd_pwr      cd_crd      cd_trn      cd_reg      cd_upk_rdr   cd_upk_rdr   cd_upk_rdr
                                                                           _single                   _hdr
=========================  ==========  ==========  ==========  ==========  ===========  ===========  ==================
cells after synthesis      4,346       5,557       7,913       13,970      7,594        10,729       11,965
routed nets                5,331       6,247       8,544       17,231      7,484        10,514       11,891
unrouted nets              0           0           0           0           0            0            0
router DRC violations      0           0           0           0           0            0            0
first max path, WC (ps)    1,003.6     1,113.6     897.2       1,241.4     1,378.3      1,333.3      1,311.4
first min path, WC (ps)    43.8        47.4        64.8        34.8        67.6         37.1         42.4
first max path, BC (ps)    1,223.8     1,274.6     1,191.3     1,441.9     1,423.1      1,401.8      1,393.2
first min path, BC (ps)    47.3        53.3        55.9        43.1        52.5         40.0         45.0
cell area (um2)            680         748         955         2,392       1,124        1,589        1,807
utilization                34 percent  43 percent  42 percent  45 percent  40 percent   41 percent   41 percent
run time                   10 min      9 min       15 min      24 min      24 min       42 min       34 min
peak memory                2.5 GB      3.2 GB      3.2 GB      5.8 GB      5.9 GB       12.6 GB      5.2 GB
=========================  ==========  ==========  ==========  ==========  ===========  ===========  ==================

cd_pwr now takes 30 percent utilization (``syn/config.mk``). At the default 40 percent a run on the same RTL kept two M5 spacing violations after detailed routing. cd_crd gives exactly the figures of its layout on the 1.0.1 RTL, which 1.1 does not change for this unit, although that run used one thread.

Both halves of cd_rtx were laid out as blocks of their own with ``make pnr UNIT=cd_rtx SUB=cd_rtx_tx`` and ``SUB=cd_rtx_rx``, with the port budgets of ``syn/cd_rtx_tx.sdc`` and ``syn/cd_rtx_rx.sdc`` and the same settings, so cd_rtx is the first of the units past 40,000 cells with a complete layout, by sub-blocks. The glue of the unit top (16 cells) is timed only in the assembled synthesis (``syn/flow.sh assemble cd_rtx``), not after layout.

=========================  ==============  ==============
Check                      cd_rtx_tx       cd_rtx_rx
=========================  ==============  ==============
cells after synthesis      17,772          25,529
RAM macros                 8 128x64        none
routed nets                20,402          27,074
unrouted nets              0               0
router DRC violations      0               0
first max path, WC (ps)    1,232.5         1,257.1
first min path, WC (ps)    50.4            37.2
first max path, BC (ps)    1,340.7         1,342.2
first min path, BC (ps)    49.1            35.8
cell area (um2)            5,191           4,156
utilization                42 percent      42 percent
run time                   32 min          39 min
peak memory                7.6 GB          9.2 GB
=========================  ==============  ==============

The three readers of cd_upk were laid out with the unit's default port budgets (625 ps on every port), before ``syn/cd_upk_budget.sdc`` split the paths between the sub-blocks. Under that file their synthesis slack is 25.1 to 35.2 ps instead of about 290 ps, so the layouts show that the blocks route cleanly but not that they close timing under their real budgets, and they must be run again with it. The B queue of cd_upk (``make pnr UNIT=cd_upk SUB=cd_upk_bq``, 1,960 cells and six RAM tiles at 25 percent utilization) passed the earlier check too, with no router DRC violation, a first max path of 1,314.8 ps at WC and 1,397.0 ps at BC and a first min path of 59.9 ps at WC and 51.0 ps at BC, 3,704 routed nets, 1,700 um2 with its macros, in 15 min and 4.4 GB. The cd_upk parser and buffer, and the blocks of cd_axs, cd_stm and cd_lan, have no layout yet. cd_upk_rdr held 12.6 GB in detailed routing, far more than its size suggests, so even a block of this size should not share the machine with two top-level builds.

The small units were placed and routed one at a time with ``make pnr UNIT=<unit>``, on two threads each. The table gives the checks of the earlier ``syn/signoff.tcl`` on the routed design. Routed nets count every signal net with at least two pins, and an unrouted net is one of those without wires.

========================  ============  ============  ============  ============  ============
Check                     cd_pwr        cd_crd        cd_sbd        cd_reg        cd_trn
========================  ============  ============  ============  ============  ============
cells after synthesis     4,236         5,178         5,210         13,602        7,892
routed nets               5,176         6,242         5,863         18,063        8,591
unrouted nets             0             0             0             0             0
router DRC violations     0             0             0             0             0
first max path, WC (ps)   1,027.5       1,172.4       1,317.0       1,182.4       1,094.7
first min path, WC (ps)   39.1          22.7          21.0          38.4          35.7
first max path, BC (ps)   1,237.8       1,330.1       1,387.2       1,464.0       1,292.7
first min path, BC (ps)   44.5          30.8          29.6          28.1          32.8
cell area (um2)           657           736           844           2,404         953
utilization               45 percent    45 percent    43 percent    46 percent    43 percent
run time                  20 minutes    16 minutes    24 minutes    36 minutes    23 minutes
========================  ============  ============  ============  ============  ============

cd_pwr and cd_sbd were laid out again on the release RTL, with ``NUM_CORES=2`` on two cores of their own while other runs used the rest of the machine. cd_crd, cd_reg and cd_trn are from earlier RTL: cd_crd before its parser limit change and cd_trn before its TRAIN change, and cd_reg has not changed since. The cell counts come from the synthesis step of each layout run, so the earlier ones differ a little from the synthesis table above. The slack after routing comes from OpenSTA with propagated clocks and the parasitics that OpenRCX extracted from the routed design (``6_final.spef``). The cell area includes the buffers that placement and timing repair added, so it is larger than the synthesis area in the table above. No sign-off DRC deck or LVS is run. The checks are the router's own and KLayout's check that every LEF cell has a layout.

The larger units were laid out with ``make pnr UNIT=<unit>`` and ``NUM_CORES=4`` on four cores of their own, one run at a time. The RTL of both units is the release RTL. cd_axm ran with its own floorplan settings (see Flow settings). The cell count after layout leaves out the fill and tap cells.

=============================  =============================  =============================
Check                          cd_pck                         cd_axm
=============================  =============================  =============================
cells after synthesis          39,012                         23,068
cells after layout             42,350                         28,473
RAM macros                     none                           35
die (um)                       115.5 x 115.5                  177.9 x 177.9
core area (um2)                12,866                         30,914
cell area (um2)                5,623                          8,476
utilization                    44 percent                     27 percent
routed nets                    47,339                         31,069
unrouted nets                  0                              0
router DRC violations          0                              0
first max path, WC (ps)        1,014.2                        788.6
first min path, WC (ps)        33.8                           148.4
first max path, BC (ps)        1,241.9                        1,114.6
first min path, BC (ps)        33.2                           109.1
detailed routing               7 iterations, 1 h 49 min       47 passes, 1 h 46 min
run time                       3 h 15 min                     2 h 21 min
peak memory                    14.6 GB                        16.4 GB
=============================  =============================  =============================

Placement first removed the 4,682 buffers of synthesis. Of the 7,327 buffers that timing repair added after that, 5,796 are the buffers that placement puts on every data port. Global routing had no overflow, with 52 percent of M2 and 50 percent of M3 in use. Detailed routing started with 13,890 violations after its first pass, most of them end-of-line keep-out and spacing on M2 and M3 among the standard cells. The next passes left 2,389, 1,691, 43, 5 and 5, and the seventh pass (iteration 6) left none. The router held 12 to 14 GB for all of its 1 h 49 min, so a run of this size must have the machine to itself apart from unit builds.

A layout of cd_rtx (before its last control-flit change) passed placement and clock tree synthesis and was stopped by the kernel for lack of memory after 36 minutes of detailed routing, at 12 GB, while two top-level testbench builds ran beside it. It says nothing about the unit itself, but a layout cannot share the machine with a top-level build.

The first layout of cd_axm, at 40 percent utilization, a density of 0.60 and a 2 um halo, placed and passed clock tree synthesis, then stopped in global routing after 18 minutes with congestion: a total overflow of 49, at most 4 in one tile in each direction, against an average use of 26.6 percent of the routing resources. The overflow was local to the slot RAMs with their 128-bit ports. The second run, at 25 percent, 0.45 and a 6 um halo, routed globally with no overflow at 15.9 percent use. Clock tree synthesis added 82 hold buffers. Detailed routing left 6,559 violations after its first pass, then 645, 281 and 2, and one M5 spacing violation stayed through the later passes until the pass of iteration 60 (the router skips some iterations) cleared it, four short of the router's limit. The router held about 15 GB for most of its 1 h 46 min and peaked at 16.4 GB, beside the ``cd_top`` synthesis and testbench builds, which left under 2 GB free at times. A unit with a larger die than this one should not share the machine.

cd_stm was run twice on the 1.0.1 RTL with ``make pnr UNIT=cd_stm`` and ``NUM_CORES=4``, beside unit builds and top-level testbench builds that kept the machine's load between 12 and 28. Synthesis gave 42,943 cells with 274.3 ps of slack. The first run, at 40 percent utilization, a density of 0.60 and a 2 um halo, stopped after 30 minutes in detailed placement, which found no site for 43 cells inside the tile groups of the two builders' slot RAMs (``DPL-0036``). The second run used the settings of cd_axm (25 percent, 0.45 and a 6 um halo). It placed and passed clock tree synthesis, then stopped after 1 h 10 min of global routing with congestion at 29 percent average use: a total overflow of 1,160 after 30 extra iterations, at most 14 in one tile horizontally and 11 vertically, spread over every layer from M2 to M7 (344 on M6). The run took 1 h 50 min and 2.3 GB at its peak. Both attempts are recorded as a miss. The tiles of cd_stm are the same kind as those of cd_axm, but cd_stm has two builders and 98 tiles (90 ``fakeregfile_32x46`` and 8 ``fakeregfile_64x64``) against 35. A floorplan that places the two builders' tiles in separate columns, or a builder with fewer and wider slot RAMs, is the next step.

cd_crd was laid out again on the 1.0.1 RTL, which is the RTL of release 1.0 for this unit, with ``make pnr UNIT=cd_crd`` on one thread beside other runs: 5,557 cells, 6,247 routed nets, no unrouted net and no router DRC violation, and under the earlier check a first max path of 1,113.6 ps at WC and 1,274.6 ps at BC and a first min path of 47.4 ps at WC and 53.3 ps at BC, in 42 min and 3.0 GB.

cd_rtx was run again on the 1.0.1 RTL (41,885 cells, 221.1 ps of slack) with ``make pnr UNIT=cd_rtx`` and ``NUM_CORES=4``, beside unit builds and up to two top-level testbench builds that kept the load between 12 and 35. It placed at 41 percent utilization (44,032 cells after placement), passed clock tree synthesis and routed globally with no overflow at 16 percent use. Detailed routing left 8,993 violations after its first pass, which took about 65 minutes, and had brought them to 6,608 at 40 percent of the second pass when we stopped the run after 2 h 32 min, to give the memory to the top-level testbench builds of the FEC option. The router then held 15.6 GB. The out-of-memory killer had already stopped three testbench builds beside it, so this size of run and a top-level build cannot share a 24 GB machine. The run is not counted as an attempt at the unit, and cd_rtx has no layout yet.

Layout was not run to completion on these blocks:

* cd_rtx (41,885 cells on the 1.0.1 RTL, stopped in detailed routing as above), cd_lan (59,005 on the 1.0.1 RTL) and cd_axs (45,314), which fit one run each but were not run to the end.
* cd_stm (42,943), which stopped in detailed placement and then in global routing, as above.
* cd_upk, because at 121,916 cells it is above the roughly 60,000 cells that one layout run can take in 24 GB. Its sub-blocks can be laid out one at a time, and each has passed its floorplan (see Sub-blocks of cd_upk), but none has been laid out.
* ``cd_top``, which is to be laid out unit by unit.

Without these runs ``make pnr`` as a whole has not passed.
