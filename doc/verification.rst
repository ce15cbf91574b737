Cordierite-D2D verification
===========================

The top-level testbench (``dv/tb``) connects two ``cd_top`` instances, die A and die B, through a lane model in each direction and a pair of sideband wires. Both dies share one 480 MHz ``lclk``, and each has its own 100 MHz ``aclk`` at a phase drawn from the seed. Every port of each die is driven by a bus-functional model, and one transaction-level reference model per direction and traffic kind predicts what must come out of the far die. The testbench and its tests were written from the interface specification and the top-level port list only, without reading the unit RTL.

A test is a task in ``tb_tests.svh`` selected with ``+TEST=<name>``. It resets both dies, trains the link as software would, moves traffic with the bus-functional models and ends with a drain, in which every reference model must see everything that was sent delivered within 60,000 cycles. The test passes only when no ``ERROR`` line was printed, and it then prints ``TEST PASSED``. Every test has a cycle budget (``+WATCHDOG``, 400,000 cycles by default), and a test that runs past it fails.

Bring-up
--------

Training follows the sequence software uses. For example, ``bringup_x16`` runs:

.. code-block:: systemverilog

   die_a.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN);
   die_b.apb.apb_write(CD_LINK_CFG, WIDTH_X16 | SPARE_EN | AUTO_TRAIN);
   die_a.apb.apb_write(CD_LINK_CTRL, TRAIN);
   die_a.apb.apb_poll(CD_LINK_STS, ACTIVE, 20000, ok);

Die B keeps ``AUTO_TRAIN`` set, so it follows the TRAIN written on die A. ``apb_poll`` counts ``lclk`` cycles, because the specification bounds training in ``lclk`` cycles.

Testbench components
--------------------

=====================  ==================================================================================
Component              Job
=====================  ==================================================================================
``tb_phy_pwr``         PHY power model of one die. ``phy_pwr_ack`` follows ``phy_pwr_req`` per lane after
                       the P1-to-P0 wake time (32 cycles, ``+WAKE``), 4 cycles into P1, 8 cycles into P2
                       or P3 and 300 cycles out of P2 or P3. ``phy_pll_lock`` is high in P0 and P1.
``tb_lane_model``      One direction of the channel: 14 cycles of delay (``+DELAY``), per-lane skew of 0
                       to 4 words, lane reversal (transmit lane p arrives on receive lane 17-p), bit
                       errors, a dead lane that delivers garbage or zero from a given cycle, and
                       ``phy_rx_eidle`` high while the far transmit lane is not in P0. A lane whose
                       receiver is in P2 or P3 delivers zero.
``tb_lane_mon``        Watches one die's ``phy_tx_data`` before the lane model (see below).
``tb_sb_wire``         Sideband wire pair with an optional bit-error injector and a frame decoder
                       (``+SB_TRACE``).
``tb_axi_mgr``         AXI4 manager on ``s_axi``. Requests are queued and issued on all five channels at
                       once, with random valid gaps and random or held BREADY and RREADY.
``tb_axi_mem``         Memory subordinate on ``m_axi`` with random ready, read latency (for example 130
                       cycles, 270 ns, in ``rd_throughput``) and write response latency.
``tb_axis_src/sink``   Stream source with TID, TDEST, TUSER, sparse TKEEP, beat-level interleaving of
                       several TIDs and a mid-packet pause, and a sink with random TREADY.
``tb_flit_src/sink``   Raw flit source and sink.
``tb_apb``             APB4 master: ``apb_write``, ``apb_read``, ``apb_poll``.
``tb_qch``             Q-Channel controller. ``qchan_request(state)`` on a die writes
                       ``CD_PWR_CFG.QSTATE``, drops QREQn and waits for QACCEPTn or QDENY.
=====================  ==================================================================================

Reference models
~~~~~~~~~~~~~~~~

``tb_axi_ref`` follows one direction, from the subordinate port of one die to the manager port of the other. Every AW and AR accepted locally must appear once at the far port, in local acceptance order per ID, with the same address, length, size, burst, ID, user, QoS, region, cache, prot and lock. Write beats must arrive with the same strobes and user, the same data on strobed bytes and WLAST on the right beat. Far write responses and read beats are recorded, and the local B and R must return them once, in order per ID, with the same response, user and data. Read data is also compared with a reference memory, which is updated when a write's B arrives. A read is compared only when none of its 64-byte lines had a write pending or completing while it was outstanding, because the specification leaves that order free.

``tb_axis_ref`` expects every stream beat once, in order per TID, identical in TDATA, TKEEP, TLAST, TID, TDEST and TUSER. ``tb_flit_ref`` expects raw flits whole, once and in order, with ``m_flit_last`` on the fourth beat. In the reset tests the models accept link loss as the specification describes: SLVERR for outstanding AXI transactions, a TKEEP-zero TLAST beat closing a cut packet, whole packets and raw flits lost with the link. After the loss window every beat sent later must arrive again.

Lane monitor
~~~~~~~~~~~~

The monitor learns the logical lane of each physical lane from MARKER words, reseeds its own model of the lane scrambler at every SYNC, descrambles, and rebuilds beats and flits at the width given by the lanes synced with logical lane 0 and by width LMs. For every flit it checks both CRC fields against zlib ``crc32()`` over DPI-C (``tb_crc.c``), that the kind in the type byte is not zero, that control flits carry sequence zero and empty slots, that idle beats are zero, that new data flits are numbered without gaps, that every replayed flit carries the same payload as its first transmission, and that every message has a known opcode with zero slots after the end opcode. It counts flits, data flits, control flits, NAKs, replays and messages per class, and keeps the last credit counter of each class with the cycle it changed. Because the transmitter must always be right, a CRC mismatch here is an error.

Flit errors are chosen by the monitor, which sees the flit boundaries: at each flit start it corrupts, with probability FER, one random bit of one random word of an active lane of that flit, and the lane model applies the flip after the monitor. It can also corrupt the next flit of a given kind once, for the directed cases.

Tests
-----

Targets come from the requirements. A test that measures a target prints a ``RESULT`` line and fails when the target is missed.

.. list-table::
   :header-rows: 1
   :widths: 18 52 20 10

   * - Test
     - What it checks
     - Target or result
     - Status
   * - bringup_x16
     - Training from die A at x16, CD_ID, CD_LINK_STS (ACTIVE, LSTATE, widths, SB_UP), CD_LANE_STS, CD_RX_MAP against the lanes and SYNC on 16 lanes, then a little AXI and stream traffic
     - ACTIVE within 20,000 cycles
     - passes (``make test``)
   * - bringup_x8, bringup_x4
     - The same with the width limit at x8 and x4
     - as above
     - passes (``make test``)
   * - bringup_rev_skew_dead
     - Reversal both ways, skew up to 4 words per lane and one dead transmit lane of die A from reset, with SPARE_EN: x16, REVERSED, lane status and map around the dead lane
     - stays x16
     - fails: traffic not drained within 60,000 cycles
   * - axi_basic
     - Single beats of every size, INCR, WRAP, FIXED and 64-beat bursts with partial strobes both ways, then reads of the same bytes and a 256-beat read
     - all checked
     - passes (``make test``)
   * - pair_stream_x16
     - 64 packets of 4 KiB each way, payload at the sink against 64 bytes per cycle
     - ``payload_pct`` at least 90
     - fails: A to B 23.7 percent, B to A 91.0 percent
   * - wr_throughput
     - 192 writes of 1 KiB from die A with the width policy on, W payload at die B
     - ``payload_pct`` at least 88
     - passes (``make test``)
   * - ar_latency
     - Single reads on an idle ACTIVE x16 link (STANDBY off, width policy on), AR handshake at A to ARVALID at B less the lane delay
     - at most 24 cycles
     - fails: 45 cycles worst (min 21, mean 38.1) with the width policy on
   * - rd_throughput
     - 2,048 reads of 64 bytes with a 130-cycle memory at die B, read data at A
     - ``read_pct`` printed
     - passes (``make test``)
   * - credit_loop
     - A stream message out to its credit return on an idle link, and the rows granted to the stream class beyond those its consumer freed under load
     - printed
     - passes (``make test``)
   * - random_mixed
     - AXI of every burst type and size, interleaved streams with sparse TKEEP and raw flits both ways, backpressure on every ready and gaps on every valid
     - all checked
     - fails: far W beats shifted by one beat (data corruption)
   * - rready_block
     - RREADY held low at A while 64 writes complete
     - all 64 B arrive
     - passes (``make test``)
   * - bready_block
     - BREADY held low at A while 64 reads complete
     - all 64 reads complete
     - passes (``make test``)
   * - retry_fer
     - 48 packets each way without errors, then the same with ``+FER`` on both directions
     - goodput at least 90 percent of the error-free figure
     - fails: traffic not drained after errors
   * - lane_repair
     - Die A transmit lane ``+FAIL_LANE`` dies under traffic, the link retrains onto a spare and every transaction completes
     - x16, nothing lost
     - fails: far W beats with zero data after the lane dies
   * - pm_residency
     - 4 KiB bursts at ``+LOAD`` percent, transmit power state per cycle from the lane acknowledges, and each wake's first-beat latency against an awake baseline and the PHY wake time
     - 80 percent in STANDBY or deeper, 16 cycles per wake
     - fails: 72.6 and 66.1 percent in STANDBY or deeper
   * - reset_link_a
     - ``lrst_n`` of die A alone in mid-traffic: quiet ports in reset, a read taken in the first cycle after reset and answered SLVERR, die B goes DOWN, outstanding transactions complete, retraining and traffic after it
     - all complete
     - fails: AXI transactions not completed after the reset
   * - reset_aux_a
     - The same with ``arst_n``, plus an APB read in the first ``aclk`` cycle after release and registers back at their reset values
     - all complete
     - fails: AXI transactions not completed after the reset
   * - stream_pause
     - The source stops after five beats of a packet, and the five beats must arrive while it waits
     - arrive within the flush time
     - passes (``make test``)
   * - ack_only
     - One-way stream, so the return direction carries ACK-only control flits
     - no replay or timeout
     - passes (``make test``)
   * - credit_update_lost
     - The first control flit after a burst is corrupted, and the next burst must still be delivered
     - completes
     - passes (``make test``)
   * - seq_wrap_replay
     - FER of 2e-2 until a replay runs across the sequence wrap
     - a wrapped replay
     - passes (``make test``)
   * - nak_standby
     - The last data flit of each burst is corrupted, so its NAK meets the idle timer
     - replays, completes
     - passes (``make test``)
   * - width_fail
     - Width policy with a 256-cycle window under light load, and a lane fails once the width has changed
     - completes
     - fails: CRC errors on the wire after a width change
   * - width_cross
     - Both directions narrow and widen under light load with FER 1e-2, so LM flits and their ACKs are hit
     - width changes both ways, completes
     - fails: CRC errors on the wire after a width change
   * - retry_sparse
     - Mostly zero, sparse stream data with FER 1e-2
     - no retrain
     - passes (``make test``)
   * - wake_same_cycle
     - Both dies in STANDBY get traffic in the same cycle
     - completes
     - fails: the dies do not reach STANDBY within 600 idle cycles
   * - qchan_replay
     - Q-Channel SLEEP request at die A during a replay
     - accept or deny, completes
     - passes (``make test``)
   * - qchan_traffic, qchan_traffic_off
     - AXI requests at die B in every cycle around die A's SLEEP (or OFF) handshake, four times
     - nothing lost
     - passes (``make test``)
   * - qchan_stalled_sink
     - OFF requested at A while a packet waits behind die B's stalled m_axis
     - denied
     - passes (``make test``)
   * - model_cases
     - Directed cases from the retry model, read from ``dv/tests/cases``
     - cases pass
     - fails: the testbench does not read the case file yet

Cover points
~~~~~~~~~~~~

===========================================  ============================================================
Cover point                                   Where it is reached
===========================================  ============================================================
every AXI burst type, size 1 to 64 bytes      axi_basic, random_mixed
256-beat read, 64-beat write                  axi_basic
partial strobes and sparse TKEEP              axi_basic, random_mixed
beat-level TID interleaving                   random_mixed
128 reads outstanding                         rd_throughput
RREADY or BREADY held with 64 outstanding     rready_block, bready_block
NAK, replay, replay across the wrap           retry_fer, seq_wrap_replay, nak_standby
control flit with only an ACK                 ack_only
lost credit update                            credit_update_lost
retrain onto a spare lane                     lane_repair, bringup_rev_skew_dead
width change and lane failure during it       width_fail
STANDBY entry and wake from both dies         pm_residency, wake_same_cycle
Q-Channel accept and deny, SLEEP and OFF      qchan_traffic, qchan_traffic_off, qchan_replay
reset of each domain alone in mid-traffic     reset_link_a, reset_aux_a
===========================================  ============================================================

Current results
---------------

All 34 top-level tests were run with ``make test`` (the list in ``dv/tests/list.txt``, one seed each). Nineteen pass and fifteen fail; the status column above gives the first error or the missed figure of each, and the README lists them as known issues. Two early failures turned out to be the design and one the testbench. TRAIN written before the sideband came up was dropped when the partner's RESET frame arrived (fixed in cd_trn). The lane monitor read the unscrambled zero words that a transmitter sends while its lanes go into STANDBY as data; the specification now says a receiver leaves data mode on them, and the monitor follows it. The reference models and the far memory model also ignore the cycles before the power-on reset reaches the flops, when the ports hold random values. The cases are kept in ``dv/tests/cases/failures.txt``.

Plusargs
--------

=================  ================================================================
Plusarg            Meaning
=================  ================================================================
``+TEST``          test name
``+SEED``          seed of every random choice in the testbench
``+FER``           flit error rate for retry_fer (1e-3)
``+LOAD``          offered load in percent for pm_residency (5)
``+FAIL_LANE``     transmit lane of die A that dies in lane_repair (6)
``+DELAY``         one-way lane delay in cycles (14)
``+WAKE``          PHY P1-to-P0 wake time in cycles (32)
``+PACKETS``       packets per phase in retry_fer (48)
``+BURSTS``        bursts in pm_residency (24)
``+WATCHDOG``      cycle budget
``+WAIT_SB``       diagnostic only: wait for SB_UP before writing TRAIN
``+LANE_DUMP``     print raw and descrambled words of lanes 0 to 3 for this many cycles
                   after each SYNC
``+SB_TRACE``,     print sideband frames, lane events, PHY lane 0 states and polled
``+LANE_TRACE``,   register values
``+PHY_TRACE``,
``+POLL_TRACE``
=================  ================================================================

Planted faults
--------------

``make mutants`` applies each row of ``dv/mutants/table.tsv`` (deliberate test bugs, one line each) to its own copy of ``rtl/`` and runs the test the row names. A row counts only when that test fails. A row marked equivalent is proved again on every run by its Yosys script in ``dv/mutants/proofs``, in which ``{gold}`` stands for the product and ``{gate}`` for the mutated copy, so a change to the product that breaks the argument fails the target. m16 is proved on the RAM wrapper at 8 bits instead of 512, because every bit column of the wrapper is written and read under the same enable and address. m21 is proved on the AW queue alone. A waived row carries its reason in the table and is not run.
