Cordierite-D2D verification
===========================

The top-level testbench (``dv/tb``) connects two ``cd_top`` instances, die A and die B, through a lane model in each direction and a pair of sideband wires. Both dies share one 480 MHz ``lclk``, and each has its own 100 MHz ``aclk`` at a phase drawn from the seed. Each ``cd_top`` takes ``lclk`` through a clock gate in ``tb_die`` whose enable is latched while the clock is low, so a test can stop one die's clock, as a SoC does in Q_STOPPED, while the models around it keep running. Every port of each die is driven by a bus-functional model, and one transaction-level reference model per direction and traffic kind predicts what must come out of the far die. The testbench and its tests were written from the interface specification and the top-level port list only, without reading the unit RTL.

A test is a task selected with ``+TEST=<name>``. The tasks live in ``tb_tests.svh``, ``tb_tests_thru.svh``, ``tb_tests_link.svh``, ``tb_tests_power.svh``, ``tb_tests_regs.svh``, ``tb_tests_stream.svh``, ``tb_tests_axi.svh`` and ``tb_tests_events.svh``, which ``tb_top`` includes, and ``run_test`` starts the selected one in a fork of its own. We need the fork for the build. Verilator inlines tasks, so without it every test ended up in one very large coroutine, while with it each test is a C++ function of its own that ``run_tests.py`` can place in a file of its own (``--output-groups 0``). The testbench's files are then compiled at ``-O0`` and the design's at ``-O1``. A test resets both dies, trains the link as software would, moves traffic with the bus-functional models and ends with a drain, in which every reference model must see everything that was sent delivered within 60,000 cycles. The test passes only when no ``ERROR`` line was printed, and it then prints ``TEST PASSED``. Every test has a cycle budget (``+WATCHDOG``, 400,000 cycles by default), and a test that runs past it fails.

Test list
---------

``dv/tests/list.txt`` holds one row per run: kind (``unit`` or ``top``), name, seed, plusargs and the expected outcome, ``pass`` or ``known-fail``. A unit row is named ``<unit>.<case>`` and runs the binary of ``dv/unit/<unit>`` with ``+TEST=<case>``. ``make test`` takes the builds and the rows from one queue, as many at a time as there are cores. Every binary is built once, builds go ahead of rows, and a row is queued as soon as its own binary is built, so the unit benches build and run while the top-level testbench is still building. A row fails when its run exits with an error, prints an ``ERROR`` or ``TEST FAILED`` line, prints no ``TEST PASSED`` line, crashes or runs past its time limit (600 s, ``TIMEOUT``), or when its binary did not build. A failing known-fail row does not fail ``make test``, and one that passes is reported as fixed. ``scripts/run_tests.py --stop-on-fail`` skips the runs not yet started once a run has failed its checks and reports them as ``SKIP``. ``make mutants`` uses it (see Planted faults).

Each build and each row prints its time in seconds, and ``build/test/results.tsv`` has one line per row with the name, seed, status, category (``pass``, ``fail``, ``build``, ``crash``, ``timeout`` or ``skipped``) and the run time in seconds. Rows start longest first, so that at the end of the list no core waits on a single long row. The expected time of a row is its time in the ``results.tsv`` already in the output folder. A row without one takes its time from ``dv/tests/seconds.tsv``, and a row missing there too takes the mean of its test's other seeds in that file, or else 300 s if it is a top-level row and 40 s if it is a unit row. That file is the ``results.tsv`` of the eight-core ``.ci/run`` of the final tree under a comment line, so that a clean clone, as in CI, still starts the long top-level rows first. A row timed at 0.0 s there counts as untimed. Copy a new whole run's ``results.tsv`` over it when the list changes. The binaries are built in the same order, the top-level one first. Note that a run of part of the list writes a new ``results.tsv`` with only those rows, so the next full run falls back to the committed times for the rest. ``--list-order`` starts the rows in list order instead.

``make test TEST=<name>`` runs every row of that test. With ``SEED`` as well it runs only the first row of the test, with the seed replaced and that row's plusargs kept. ``FER``, ``LOAD`` and ``FAIL_LANE`` are added behind the row's plusargs, and the testbench takes the first value it finds, so they cannot override a plusarg the row already sets. For example, ``make test TEST=pm_residency SEED=2 LOAD=1`` still runs at 5 percent load, because the first ``pm_residency`` row sets ``+LOAD=5``, while ``make test TEST=wr_throughput SEED=2`` runs without ``+WPOL``. A test that is not in the list runs once, at seed 1 unless ``SEED`` is given, with only the plusargs of the make line.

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
``tb_sb_wire``         Sideband wire pair with an optional bit-error injector, a frame decoder
                       (``+SB_TRACE``) and a log of every frame the sending die puts on its pins
                       (opcode, sequence bit, payload, start and end), with bit 56 and the CRC-8
                       checked. With ``drop`` set it loses every frame that starts, whole.
``tb_axi_mgr``         AXI4 manager on ``s_axi``. Requests are queued and issued on all five channels at
                       once, with random valid gaps and random or held BREADY and RREADY.
``tb_axi_mem``         Memory subordinate on ``m_axi`` with random ready, read latency (for example 130
                       cycles, 270 ns, in ``rd_throughput``), write response latency and optional read
                       interleaving across IDs. The cd_axs unit testbench uses the same model with its
                       own settings (see below).
``tb_axis_src/sink``   Stream source with TID, TDEST, TUSER, sparse TKEEP, beat-level interleaving of
                       several TIDs and a mid-packet pause, and a sink with random TREADY.
``tb_flit_src/sink``   Raw flit source and sink.
``tb_apb``             APB4 master: ``apb_write``, ``apb_read``, ``apb_poll``.
``tb_qch``             Q-Channel controller. ``qchan_request(state)`` on a die writes
                       ``CD_PWR_CFG.QSTATE``, drops QREQn and waits for QACCEPTn or QDENY.
=====================  ==================================================================================

AXI memory model
~~~~~~~~~~~~~~~~

The top-level testbench and the cd_axs unit testbench share one memory model, ``dv/tb/tb_axi_mem.sv``. Its defaults are the unit testbench's settings: ready 70 to 75 percent of cycles, write responses 0 to 20 cycles after WLAST with gaps, read beats of up to four bursts interleaved (one burst per ID at a time, in order), user, QoS, region, cache and prot fields checked against the unit stimulus, which codes them from ID and address, and an image that repeats every 128 KiB. ``memory_defaults`` in the top-level testbench sets ready every cycle, no gaps, write responses after 2 cycles, reads in order after 4 cycles, W beats ahead of their AW and no repeat, and tests change these as they need (``rd_throughput`` sets the read latency, ``random_mixed`` random ready and gaps). Unwritten memory reads as word ``w`` of 64-byte line ``L`` equal to ``L * 0x9E3779B9 ^ w * 0x01010101`` (32 bits), and the reference models of both testbenches start from the same contents.

The memory can also keep AXI4 exclusive reservations of its own (``exclusive_monitor``), which ``axi_exclusive_pass`` turns on. An exclusive read records a reservation for its ID over the bytes the burst touches, replacing that ID's previous one, and returns EXOKAY. An exclusive write whose ID holds a reservation covering its bytes is done and returns EXOKAY, and any other exclusive write is dropped and returns OKAY. Every write that is done clears the reservations it overlaps, its own ID's included. With the monitor off, as in every other test, an exclusive read returns OKAY and an exclusive write is done like a normal one. The memory's ``xmon_en`` input tells it that the cd_axm in front of it answers exclusives, and an AxLOCK that reaches it then is an error. ``random_mixed`` draws BUSER per response and RUSER per beat at random, and the manager changes WUSER within a burst.

Reference models
~~~~~~~~~~~~~~~~

``tb_axi_ref`` follows one direction, from the subordinate port of one die to the manager port of the other. Every AW and AR accepted locally must appear once at the far port, in local acceptance order per ID, with the same address, length, size, burst, ID, user, QoS, region, cache, prot and lock. Write beats must arrive with the same strobes and user, the same data on strobed bytes and WLAST on the right beat. Far write responses and read beats are recorded, and the local B and R must return them once, in order per ID, with the same response, user and data. Read data is also compared with a reference memory, which is updated when a write's B arrives. A read is compared only when none of its 64-byte lines had a write pending or completing while it was outstanding, because the specification leaves that order free. A far request that differs is reported with the names of the fields that differ, and the model counts the requests, W beats, B responses and R beats whose side fields it compared, with the distinct values seen in each field.

With ``xmon`` set the model applies the rules of ``CD_LINK_CFG.XMON_EN`` (AXI ports in the specification) to the far cd_axm. An exclusive request must reach the far port with AxLOCK clear, and an exclusive read must return EXOKAY where the far port gave OKAY. The model keeps the reservations: eight, one per ID, the oldest replaced, taken when the exclusive read is issued at the far port and cleared by every write issued there. An exclusive write issued at the far port must hold a reservation and returns EXOKAY. One that is not issued must return OKAY with BUSER zero, must not hold a reservation, and leaves the reference memory alone. A retrain leaves the reservations, and the test clears them at a link loss. The outcome is not judged while another write or exclusive read to the same lines is in flight, because the order in which cd_axm sees them is free. With ``far_exclusive`` set and XMON_EN clear the responses pass through unchanged, and an exclusive write that comes back OKAY leaves the reference memory alone.

With ``xmon_orders`` also set, the model judges every exclusive outcome, also while other writes to the same lines are in flight. It keeps a set of histories of the far cd_axm's reservations, each an order of events that the specification allows and that agrees with every outcome seen so far. A far AW or exclusive AR may take effect at any cycle from its valid to its handshake, so an AR and an AW whose spans meet act in either order, while the AWs keep their order on the channel. A failed exclusive write is decided where we cannot see it, at some cycle between its AW and its B at ``s_axi``. In every cycle with a far access pending, each history splits into one that takes the access now and one that waits, and identical histories are merged. An exclusive write issued at the far port keeps only the histories in which its ID held a covering reservation at that point, and a failed one keeps only those in which its reservation was missing at some cycle of its window. An outcome that leaves no history is an error. The reference memory takes every issued write in its far AW order, which is the order in which the memory applies them, so overlapping writes no longer make a line unknown and a failed exclusive write never reaches it. A read with no write to its lines in flight is compared exactly. The model also checks that an exclusive read is issued at the far port only when no other read is outstanding there, and that no read follows it before its RLAST.

``axi_exclusive_random`` uses this mode with XMON_EN set on both dies. On each die six IDs take 30 steps each on four lines, or ten IDs with ``+EXCLUSIVE_IDS=10``, so that more IDs than reservations compete. A step is mostly an exclusive read of one or two lines, a wait for its data and up to 80 cycles, and an exclusive write inside the reservation (one in ten goes outside it), and otherwise a lone exclusive write or read. Two more IDs write and read the same lines with several transactions outstanding, every ready is throttled at both ends, and the far memory reorders write responses and interleaves reads. Every line is read back at the end. Each direction must show at least five EXOKAY and five failed exclusive writes, and at least five exclusive writes judged with another write to their lines in flight.

``tb_axis_ref`` expects every stream beat once, in order per TID, identical in TDATA, TKEEP, TLAST, TID, TDEST and TUSER. ``tb_flit_ref`` expects raw flits whole, once and in order, with ``m_flit_last`` on the fourth beat. In the reset tests the models accept link loss as the specification describes: SLVERR for outstanding AXI transactions, with every remaining beat of a read SLVERR once one beat is, a TKEEP-zero TLAST beat with TDATA and TUSER zero and the packet's TDEST closing a packet that is open at ``m_axis``, and whole packets and raw flits lost with the link. After the loss window every beat sent later must arrive again.

The bus-functional models of a die share its link domain's reset, as the blocks around the adapter would on a real die. When a test resets one domain of a die, that die's AXI manager, memory, stream source and raw flit source drop their queued and outstanding work, and the reference models forget the transactions that die held: writes and reads open at its ``s_axi`` are cancelled, and the far side of the other direction forgets what its ``m_axi`` had issued. A packet that the reset die had begun at its ``s_axis`` ends, for the model, at its last accepted beat. The partner may deliver a prefix of it, and must then close it with one TKEEP-zero TLAST beat before any other beat of that TID. A raw flit begun at the reset die's ``s_flit`` is dropped whole. Packets open at the reset die's ``m_axis`` are abandoned without a closing beat, and the partner's cd_stm discards their remaining beats, including those its source has yet to offer. Within a loss window a whole packet may go missing, and the next packet of its TID is then matched from its first beat. Work queued after the reset is checked as usual.

Lane monitor
~~~~~~~~~~~~

The monitor learns the logical lane of each physical lane from MARKER words, reseeds its own model of the lane scrambler at every SYNC, descrambles, and rebuilds beats and flits. After training or a wake the width is that of the lanes synced with logical lane 0. After that each flit is decoded at the width the width change rule gives it: a new data flit at the width set by the last width LM, a replayed data flit at the width of its first transmission, and a control flit at the width on the wire, which changes with the SYNC that restarts the lanes of a new width. For every flit it checks both CRC fields against zlib ``crc32()`` over DPI-C (``tb_crc.c``), that the kind in the type byte is not zero, that control flits carry sequence zero and empty slots, that idle beats are zero, that new data flits are numbered without gaps, that every replayed flit carries the same payload as its first transmission, and that every message has a known opcode with zero slots after the end opcode. It counts flits, data flits, control flits, NAKs, replays and messages per class, and keeps the last credit counter of each class with the cycle it changed. For the figure tests it also counts, over first transmissions, the slots in use before the end opcode of each data flit, the R messages and their segments (a segment with its last bit set is one whole read of up to 16 beats), and the beats and slots of every ST message in order. While ``keep_log`` is set it also keeps the header slot of every message of each class in order. Every credit-release LM is kept with the start cycle of its flit and the rows it returns per class, and the reclaim request and starved flags are counted from the type byte of every good flit. Because the transmitter must always be right, a CRC mismatch here is an error.

While a test sets ``keep_log``, the monitor also logs every good flit: its start cycle and time, its length in cycles, the type byte, sequence number, ACK and credits of its header, whether it is a first transmission, whether it carries a width LM, and whether a message of the sender continues into its next data flit. A flit has arrived whole at the far pins ``DELAY`` plus its length less one cycle after its start. Tests read the logs of both directions together to judge timing between them, for example how soon a starved flag is answered.

At a width switch the transmitter sends SYNC on every lane of the new width while the lanes that leave carry zero. The monitor treats SYNC on logical lane 0 in data mode as a switch and reports an error if another lane in data mode carries anything but SYNC or zero in that cycle. Between a width LM that changes the width and the switch only idle beats may follow, unless a replay goes back to the LM. A retrain cancels a pending change, so an LM replayed after training no longer switches the monitor. A flit that is cut because its lanes leave data mode is judged later: a retrain may cut a flit, because the full replay after it restores every data flit, so the cut is forgiven when ALIGN follows, and it is an error when flits resume, or the lanes restart with SYNC, without training in between.

Flit errors are chosen by the monitor, which sees the flit boundaries. At each flit start it corrupts, with probability FER, one random bit of one random word of an active lane of that flit, and the lane model applies the flip after the monitor. The type byte of each beat is never hit, so the far receiver frames every damaged flit at its true start. The lane delay leaves time to decide on a whole flit before any of it reaches the far die, so the monitor can also drop a flit, by XORing every word with its clear value, which leaves scrambled idle beats on the wire. The directed controls are listed under Link tests.

The monitor also frames the beats as the far receiver gets them. The lane model reports every word it changed (a flip, a dead lane or a failed lane), and once every lane has delivered a cycle, skew included, the monitor adds that damage to its own clear words and runs the receiver's rule at the receiver's width: outside a flit, a beat with a non-zero type byte starts a four-beat window, discarding or not. A window fails when either CRC field does not match zlib, the second taken over bytes 0 to 123 and 128 to 251. The model discards after a failed window until four beats with a zero type byte have followed, counting from the beat after that window as the receiver does, and only the windows it judges outside a discard count towards the eight errors in a row that request a retrain. It accepts the expected sequence number only when not discarding, and switches its width when it accepts a width LM. A lane under the receiver's width that carries no data at the transmitter (the receiver missed an LM, so the transmitter is narrower) gives a word the model cannot know, and a window holding one counts as a CRC error. A SYNC in data mode restarts the beat phase. When logical lane 0 leaves data mode for a retrain or STANDBY, the model leaves it too and drops the window in progress, unless the damage of that cycle leaves a lane under the receiver's width more than one bit off zero with FEC on (any bit with FEC off) and no lane in electrical idle, because the receiver then stays in data mode. This happens when a retrain cuts a damaged flit, as the flips meant for its missing beats still land on the zero words in their cycles. The beat the receiver builds then is descrambled zeros that we cannot know, so it counts as unknown, starts a window if none is open, and a window that it completes counts as a CRC error and, with FEC on, as uncorrectable. The model keeps a second count of corrected symbols and uncorrectable windows that stops, like the CRC count, at the window that completes the receiver's own error run, because the receiver ignores every beat after it until data resumes.

Tests
-----

Targets come from the requirements. A test that measures a target prints a ``RESULT`` line and fails when the target is missed. The tests on retry, lane repair, width change, throughput, latency and credits are described under Link tests. The last column gives each row's expectation in ``dv/tests/list.txt``, and Current results gives what a run of the whole list gave.

.. list-table::
   :header-rows: 1
   :widths: 18 52 20 10

   * - Test
     - What it checks
     - Target
     - List
   * - bringup_x16
     - Training from die A at x16, CD_ID, CD_LINK_STS (ACTIVE, LSTATE, widths, SB_UP), CD_LANE_STS, CD_RX_MAP against the lanes and SYNC on 16 lanes, then a little AXI and stream traffic
     - ACTIVE within 20,000 cycles
     - pass
   * - bringup_x8, bringup_x4
     - The same with the width limit at x8 and x4
     - as above
     - pass
   * - bringup_rev_skew_dead
     - Reversal both ways, skew up to 4 words per lane and one dead transmit lane of die A from reset, with SPARE_EN: x16, REVERSED, lane status and map around the dead lane
     - stays x16
     - pass
   * - axi_basic
     - Single beats of every size, INCR, WRAP, FIXED and 64-beat bursts with partial strobes both ways, then reads of the same bytes and a 256-beat read
     - all checked
     - pass
   * - axi_exclusive_pass
     - XMON_EN clear, and each far memory keeps reservations of its own. From each die: an exclusive pair, the second write of that pair, an exclusive write after another ID's write to the line, one without a read, then 60 random steps from each die at once (six IDs on four lines, plain writes among them), and every line read back against the reference memory
     - responses and data unchanged, EXOKAY and failed counts at ``s_axi`` equal to the far memory's, at least two of each kind per direction
     - pass
   * - axi_exclusive_xmon
     - XMON_EN set on both dies. From each die: a pair, the second write of a pair, a write after another ID's write, a write without a read, a write to one line of a two-line reservation, and nine IDs reading in turn, after which the first fails and the second and ninth pass. Then a pair across TRAIN written in ACTIVE, and a pair across a link-domain reset of die A while B has an exclusive read outstanding at A's slow memory
     - EXOKAY, or OKAY with BUSER zero and nothing issued, as the XMON_EN rules give; the retrain keeps the reservation, the loss clears it and the outstanding read gets SLVERR; every line read back
     - pass
   * - pair_stream_x16
     - 64 packets of 4 KiB each way, payload at the sink against 64 bytes per cycle
     - ``payload_pct`` at least 90
     - pass
   * - random_mixed
     - AXI of every burst type and size, interleaved streams with sparse TKEEP and raw flits both ways, backpressure on every ready and gaps on every valid. AxUSER, AxQOS, AxREGION, AxCACHE, AxPROT and AxLOCK at the far port, WUSER per beat (changing within bursts), and BUSER and RUSER (drawn at random by the far memory) back at ``s_axi`` are compared field by field, and each field must have taken more than one value
     - all checked
     - pass
   * - rready_block
     - RREADY held low at A while 64 writes complete
     - all 64 B arrive
     - pass
   * - bready_block
     - BREADY held low at A while 64 reads complete
     - all 64 reads complete
     - pass
   * - pm_residency
     - 4 KiB bursts at ``+LOAD`` percent, transmit power state per cycle from the lane acknowledges, each wake's first-beat latency against an awake baseline and the PHY wake time, then the exposed wake (see below)
     - 80 percent in STANDBY or deeper, 16 cycles per wake, at 5 percent load only
     - pass at 5, 1 and 20 percent, the last two printing their figures without a target
   * - reset_link_a, reset_aux_a
     - See the reset tests below
     - all complete
     - pass
   * - stream_pause
     - The source stops for 4,000 cycles after five beats of a packet, and the five beats must arrive while it waits. The flush time (``CD_CRD_CFG.ST_FLUSH``) is printed but not compared
     - arrive within 1,000 cycles of the fifth beat
     - pass
   * - ack_only
     - One-way stream, so the return direction carries ACK-only control flits
     - no replay or timeout
     - pass
   * - credit_update_lost
     - The first control flit after a burst is corrupted, and the next burst must still be delivered
     - completes
     - pass
   * - seq_wrap_replay
     - FER of 2e-2 until a replay runs across the sequence wrap
     - a wrapped replay
     - pass
   * - nak_standby
     - The last data flit of each burst is corrupted, so its NAK meets the idle timer
     - replays, completes
     - pass
   * - width_cross
     - Both directions narrow and widen under light load with FER 1e-2, so LM flits and their ACKs are hit
     - width changes both ways, completes
     - pass
   * - retry_sparse
     - Mostly zero, sparse stream data with FER 1e-2
     - no retrain
     - pass
   * - wake_same_cycle
     - Both dies in STANDBY get traffic in the same cycle
     - completes
     - pass
   * - qchan_replay
     - Q-Channel SLEEP request at die A during a replay
     - accept or deny, completes
     - pass
   * - qchan_traffic, qchan_traffic_off
     - AXI requests at die B in every cycle around die A's SLEEP (or OFF) handshake, four times
     - nothing lost
     - pass
   * - qchan_stalled_sink
     - OFF requested at A while a packet waits behind die B's stalled m_axis
     - denied
     - pass
   * - stream_corners
     - Both ways at x16. Packets of 1 to 49 beats (every length around the 16-beat segment) with thirteen TKEEP patterns, TUSER new on every beat, from beat 16 or every 17 beats, and TID and TDEST at 0, 1, 127 or 128, 254 and 255. Then three beats of each of the 256 TIDs in turn, so that every TID is open at once, 512 one-beat packets back to back, a 64 KiB packet (the specification gives no limit) among 4 KiB packets while both sinks stop for 100 to 1,500 cycles at random, and sources with gaps. ``+ST_FLUSH=0`` runs it with the one-cycle flush, and ``+NULL_BEATS`` adds beats with TKEEP all zero inside a packet, with TLAST and as a packet of their own
     - every beat reproduced exactly; ``m_axis`` and ``m_flit`` keep valid and payload until the handshake
     - pass
   * - stream_raw_link
     - Width policy on with the reset thresholds, a 512-cycle window and STANDBY off. One-beat packets of 16 TIDs every 48 cycles narrow both directions, and raw flits with interleaved packets of six TIDs widen them again, twice, with a retrain in the middle of the second light phase. A raw source stops for 1,500 cycles after two beats of a flit. Then each class runs while the other's sinks are held on both dies, and both raw sinks stop at random while both raw sources send back to back
     - two width changes or more each way; no ``m_flit`` beat before its flit is whole at ``s_flit``, and the flits before the pause out within 1,400 cycles; each class delivered while the other is stopped
     - pass
   * - axi_corners
     - Each way, 66 bursts on pages of their own with half the strobes sparse: narrow INCR from odd addresses, FIXED at unaligned addresses in every size, WRAP of every length and size starting inside the window, 256 beats in sizes 0 to 4, bursts whose last byte ends a 4 KiB page and one on the top page of the 48-bit space, all read back. Then a read queued in the cycle after the B of a write to the same bytes, and 80 random requests on 16 IDs while the far memories pick B and R among the oldest eight of different IDs and answer SLVERR or DECERR on 10 percent of read beats and 25 percent of writes
     - every read back checked against the reference memory, error counts at ``s_axi`` equal to those the far memory sent, both kinds on both channels
     - pass
   * - axi_limits
     - Die A's ``s_axi`` with one channel held at a time: 70 writes with BREADY low, 132 one-beat reads with RREADY low, 132 one-beat writes with AWVALID held back and 70 writes with WVALID held back. The AWs, W beats and ARs taken are counted at the port. The specification bounds the last two without promising that the bound is reached, so they are checked as bounds only
     - 64 AWs and 128 ARs accepted, at most 128 W bursts ahead of their AW and at most 64 AWs ahead of their data, everything completes once released
     - known-fail (66 AWs and 130 ARs, see README)
   * - axi_stress
     - Three rounds of 40 random requests each way with every channel at both ends throttled (ready 40 percent, valid gaps 30 percent), bursts of every type and size, page-end and 256-beat INCR, a quarter of them in an 8 KiB window where reads and writes to the same bytes meet, far errors on 4 percent of read beats and 15 percent of writes (SLVERR and DECERR in turn, so both kinds reach each port), and B and R out of order across IDs. Every written burst is read back afterwards
     - all checked, at least half of the read-back bursts compared (the others touched lines that two writes met in flight)
     - pass
   * - event_sleep_lane
     - STANDBY off, so the lanes carry idle beats at P0 when the request comes. A transmit lane of A dies while a SLEEP request from A or B is being answered, while both dies sleep, or while they wake, three times in an order set by the seed. A lane that dies during the handshake carries logical lane 0, so the far receiver frames its garbage at once. Mixed traffic runs before and after each round, and the retry counters are compared with the lane monitors at the end. With ``+QUEUED`` (seeds 4 and 5) both dies are given AXI writes and reads and stream packets while they sleep, so the work waits at the closed ports and the partner's own work may start the wake
     - both dies ACTIVE within 20,000 cycles of the start of each wake, the first data flit after it either the next sequence number or a replay, no TRAIN_REQ with the link-layer-reset flag after bring-up, no error response at ``s_axi`` and no SLVERR in CD_ERR_STS, the first two failures repaired onto the spares at x16 and the third at x8 from A to B, dead lanes out of B's CD_LANE_STS, CD_TX_FLITS and CD_RX_FLITS exact, LINK_DOWN never set, nothing lost. CRC and NAK counts are only printed, because the monitor cannot tell whether the far receiver found SYNC on a dead lane
     - pass at seeds 1 to 5 with the wake that falls back to a retrain, the wake ACTIVE again 9,034 to 9,472 cycles after it began at seeds 4 and 5. The rows' ``+WATCHDOG`` is 200,000 cycles, because a passing run needs more than 70,000. On the release RTL every row fails in its first round, where the link is still training 20,000 cycles after the wake (CD_LINK_STS 0x808 on both dies) and later reinitialises its link layers (see README)
   * - event_qchan_retrain
     - Nine SLEEP requests with one RETRAIN write each, the initiator alternating between A and B. On the initiator the write comes as QREQn falls (two slow far reads hold PWR_REQ back), between PWR_REQ and PWR_ACCEPT, and twice after its commitment, a number of cycles after the last bit of PWR_ACCEPT on the wire that the seed takes from 16 values between 0 and 2,000 (seeds 1 to 16 take each value twice). On the partner it comes twice before PWR_REQ begins, once held back the same way and once about 10 to 310 ``aclk`` cycles before the initiator's QREQn falls, so that PWR_REQ can meet the partner's TRAIN_REQ on the sideband, then while PWR_REQ is on the sideband, between PWR_REQ and PWR_ACCEPT, and after PWR_ACCEPT has begun. ``+WRITER=initiator`` or ``+WRITER=partner`` runs one half, and STANDBY is on for odd seeds and off for even ones. Each write is placed afterwards from the frame times in the sideband log. The partner is committed from the start of its PWR_ACCEPT, and the initiator once it has received the frame, which is no earlier than its last bit on the wire and no later than the initiator's own QACCEPTn. A write within 160 ns of either moment may go either way, because the specification gives no time for taking a frame or a register write, and so may a write on the partner before PWR_REQ, which finds it in no handshake. The log says which outcome such a round saw
     - a deny when the writer was not yet committed and an accept when it was. After an accept both dies in SLEEP within ``CD_PWR_TMR.QACCEPT`` ``aclk`` cycles of a write that fell inside the handshake, every lane at P2 and no word on the lanes, a retrain of both dies before PWR_ACCEPT when the partner's write came before PWR_REQ, and no TRAIN_REQ from the start of PWR_ACCEPT until 3,000 cycles after the wake, which serves the retrain that waited. After a deny a TRAIN_REQ from each die after the write and both ACTIVE within 20,000 cycles of QDENY. Both ACTIVE within 20,000 cycles of every exit, every point reached, no TRAIN_REQ with the link-layer-reset flag, traffic through the reference models after every round, counters exact, LINK_DOWN never set
     - pass at seeds 1, 2, 11, 12 and 16 (23 to 30 s each beside three other runs), whose late writes on the initiator come 0, 16, 40, 64, 300, 800, 1,000, 1,250, 1,500 and 2,000 cycles after PWR_ACCEPT. Seeds 1 to 16 pass. The initiator's QACCEPTn falls 9,080 ns after the last bit of PWR_ACCEPT in every round, so every late write lands while the handshake is still open, and the eight within 160 ns ended in an accept. The held PWR_REQ starts about 19,500 ns after the partner's early write, when its retrain has ended, and every such round ended in an accept. The partner's write just before the request ended in a deny in 15 seeds (at seed 10 without a PWR_REQ) and in an accept at seed 12, where PWR_REQ waited for the end of the retrain
   * - event_sleep_width
     - STANDBY off, IDLE 2,048 and WINDOW 256. Light traffic narrows both directions, then SLEEP is requested 0 to 1,900 cycles after the traffic stops, so the idle return to x16 falls before or during the handshake. Seed 1 narrows to x8 and asks from A after 0 cycles, then from B after 600. Seed 2 narrows to x4 and asks from A after 1,300, then from B after 1,900. After each wake IDLE, WINDOW and the thresholds go back to their reset values and the link is left idle for four windows
     - a SLEEP accepted while a direction is narrow, no width LM either way from the first PWR_REQ to the answer, no data flit from the partner between its PWR_ACCEPT and the next WAKE or PWR_ABORT, no width LM on the idle link after the first 200 cycles and x16 in CD_LINK_STS and on the lanes, CD_TIMEOUTS zero on both dies, no failed window and no retrain request on the undamaged link, counters exact, nothing lost
     - pass at seeds 1 and 2. On the release RTL both fail: each handshake carries 13 to 15 width LM flits (replays included) after PWR_REQ, the partner sends 7 to 9 data flits after its PWR_ACCEPT, and CD_TIMEOUTS ends at 4 and 6
   * - off_exit_ports
     - OFF entered from die A (``+INITIATOR=B`` from B), 3,000 cycles in OFF, then a 2-beat read, a 2-beat write, a one-beat stream packet and a raw flit held at the initiator's ports before QREQn rises, and in a second round at the partner's ports from the cycle the initiator's QREQn rises. ARREADY, AWREADY, TREADY and ``s_flit_ready`` of both dies are sampled every cycle from OFF to each die's first SYNC
     - every READY low until SYNC, then every request carried once and answered OKAY by the far memory, no SLVERR
     - pass at seeds 1 and 2. On the 1.1 RTL both fail: ARREADY and AWREADY high 83 cycles after ``link_pwr_en`` rose, and the read and write answered with SLVERR without reaching the far die
   * - sleep_disable
     - SLEEP from die A, DISABLE written on A (``+DISABLE_ON=B`` on B), QREQn rises, both dies wake and stay DOWN, then a one-beat read at each die, then TRAIN on both and AXI traffic each way
     - both reads answered SLVERR within 2,000 cycles with CD_ERR_STS.SLVERR set, then ACTIVE and OKAY
     - pass at seeds 1 and 2. On the 1.1 RTL the die that wrote DISABLE keeps ARREADY low and never answers
   * - qactive_lclk_stop
     - SLEEP (seeds 1 and 2) or OFF (seeds 3 and 4) requested at die A (odd seeds) or B (even seeds), two rounds. 3,000 cycles after the accept the die's CD_PWR_TMR is written with QACTIVE_IDLE 64 (0x00401000) and its lclk is stopped at the clock gate. Once QACTIVE is low, a one-beat read at 0x7000, a one-beat write, a four-beat stream packet or a raw flit (by seed and round) is offered at the sleeping die's own port, with lclk still stopped. lclk then restarts and QREQn rises
     - QACTIVE low within 1,000 ``aclk`` cycles of the write, then high within 64 ``aclk`` cycles of the first valid with lclk stopped. The specification gives no time for this, and the crossing to ``aclk`` takes a few cycles. After the exit the work is delivered once, checked by its reference model and answered OKAY
     - On the release RTL all four seeds fail in both rounds. QACTIVE is still low 1,000 ``aclk`` cycles after the valid, for ARVALID, AWVALID with WVALID, TVALID and ``s_flit_valid``, in SLEEP and OFF and at either die. Once lclk restarts and QREQn rises, every request is delivered and answered OKAY (183 to 205 s per row beside other runs on a loaded machine)
   * - reg_remote_reset
     - A remote read from die A (``+RMT_WRITE`` a write to 0x044), with B's ``arst_n`` pulsed first inside A's request frame and then between B's ACK and the end of its REG_RESP, timed from the sideband wire monitors, and after a full retraining a new access
     - a reset before the ACK completes the access after a resend, a reset after it ends the access with ERR and GO clear, the new access completes with the right data
     - pass at seeds 1 and 2. On the 1.1 RTL both fail: CD_RMT_CTRL stays BUSY (0x80000028, 0x80010044)
   * - reg_resp_stale
     - Eight rounds (``+RMT_ROUNDS`` sets the number). In each, the three registers CD_WPOL_CFG, CD_WPOL_THR and CD_IRQ_EN of both dies get random values, all different from each other, from zero and from the reset values, so every answer shows which register it came from. Die A, die B or both then start a remote read or write of one of the partner's three, the second GO up to 400 ``aclk`` cycles after the first, and the ``arst_n`` of a random die is pulsed 0 to 2,000 cycles after that, so the reset falls anywhere from the request frame to the ACK of the answer on either wire. The reset die starts a new access to another register as soon as it is out of reset, while the other die's access ends. That die's outcome is predicted from the frames the reset die had finished sending at the reset: the answer (old data), the ACK of the request (ERR) or neither (sent again and answered from the reset registers). A frame that ended within 8 ``aclk`` cycles of the reset allows either outcome
     - every GO clear within 20,000 ``aclk`` cycles of the reset with the predicted outcome, the reset die's new access answered with its own data and no ERR, a new write already carried out when GO clears and read back, the reset die's registers at their reset values except what a later write set
     - pass, with the rule of Registers that a die drops the REG_RESP it owes when the partner's RESET arrives. On RTL without that rule seed 1 fails in two of its eight rounds, in which die B is reset with its own access unanswered and its next read of 0x058 is completed by the answer owed from before the reset (0x00000000 and 0x000000d8 instead of 0x0016464b and 0x00b9074f). The late answer of the second round then completes B's read of A's CD_ID. In the eight-core ``.ci/run`` of the final tree seeds 1 to 3 pass (381 to 474 s each). The row with 16 rounds ran 13 of them without an error before the 600 s limit of ``make test`` on a loaded machine and is known-fail for that reason
   * - lane_idle_power
     - Training with WIDTH x8 on one die and x4 on the other, then x16 with SPARE_EN on both and no failed lane, STANDBY_EN cleared and 500 idle cycles each
     - ``phy_pwr_req`` P1 on every transmit lane outside the lane map and P0 on every lane in it while ACTIVE, traffic after
     - pass at seed 1. On the 1.1 RTL every lane asks for P0
   * - stream_flush
     - Case a: ``CD_WRR`` 0x000FF1FF, ST_FLUSH 32, raw flits and 1- to 16-beat writes at full rate from A beside single TID 3 beats 38 to 70 cycles apart. Case b: one packet of 200 to 400 beats at full rate while flits from A are damaged every 200 to 500 cycles. Segments are read from the ST headers at the lanes
     - no segment holds two beats offered more than ST_FLUSH cycles apart, and every segment before TLAST has 16 beats
     - pass at seed 1. On the 1.1 RTL case a puts beats offered 42 quiet cycles apart in one segment and case b closes a 6-beat segment without TLAST
   * - tx_flits_retrain
     - Streams, AXI and raw flits both ways at random rates, RETRAIN written 2 to 4 times on either die at random moments. With ``+CUT=1`` the retrains must cut flits at both dies and with ``+CUT=0`` at neither, or the case is not reached
     - CD_TX_FLITS equal to the data flits each die sent whole on its lanes, replays included, and CD_NAKS_TX, CD_TX_MSG0 to 4 and CD_RETRAINS equal to the monitors
     - pass at seeds 1, 6 and 8 with ``+CUT=1`` and 43 with ``+CUT=0``. The test prints the flits cut by the retrains at each die. Seeds 1, 6 and 8 cut flits at both dies (3 and 2, 3 and 1, 2 and 3 at A and B), so a cut flit must not be counted, and seed 43 cuts none, so a retrain between flits must leave the count alone. Of seeds 1 to 400, all of which pass, seeds 43, 85, 215 and 351 cut no flit. A row fails with "case not reached" when a later change moves its seed to the other case. On the 1.1 RTL CD_TX_FLITS is above the lane count (2,793 against 2,792 at A, 2,392 against 2,389 at B)

Cover points
~~~~~~~~~~~~

Each cover point of the plan is a named ``cover property`` in ``tb_cover.svh``. Most of them watch the ports of both dies or the counters of the two lane monitors, which decode every flit on the wire. For example, ``cover_ctl_nak_ba`` is hit in a cycle in which the B to A monitor counts a new NAK flit, and ``cover_width_8_4_ab`` in one in which the A to B monitor sees a switch from x8 to x4. A reclaim point is hit when a class that was flagged starved as the receiver asked for a reclaim sends slots again after the sender's credit release. A power point follows each die through ACTIVE (transmitter at P0 in data mode), STANDBY (P1, counted only after ACTIVE), SLEEP (every lane at P2 with ``link_pwr_en`` high) and OFF (P3 with it low), where SLEEP and OFF count only while a Q-Channel request is accepted.

``make coverage`` prints every point of the table below with its hit count and writes the same to ``build/coverage/summary.tsv``. It fails on a point with no hit unless ``dv/coverage/known_misses.tsv`` lists it (unit ``cover``, the label, 0 and a reason). It also fails when ``tb_cover.svh`` has a cover property that the table does not name, when the table names one that ``tb_cover.svh`` lacks, and when a known miss names no point of the table. The script reads the labels from this section, so every label written here must exist.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Cover properties
     - Where it is reached
   * - every AXI burst type, size 1 to 64 bytes
     - ``cover_burst_fixed``, ``cover_burst_incr``, ``cover_burst_wrap``, ``cover_size_1``, ``cover_size_2``, ``cover_size_4``, ``cover_size_8``, ``cover_size_16``, ``cover_size_32``, ``cover_size_64``
     - axi_basic, random_mixed
   * - 256-beat read, 64-beat write
     - ``cover_read_256``, ``cover_write_64``
     - axi_basic
   * - partial strobes and sparse TKEEP
     - ``cover_partial_strobe``, ``cover_sparse_tkeep``
     - axi_basic, random_mixed
   * - beat-level TID interleaving
     - ``cover_tid_interleave``
     - random_mixed
   * - 128 reads outstanding
     - ``cover_reads_128``
     - rd_throughput
   * - RREADY or BREADY held low while 64 responses of the other kind complete
     - ``cover_b_rready_held``, ``cover_r_bready_held``
     - rready_block, bready_block
   * - NAK, replay, replay across the wrap
     - ``cover_nak``, ``cover_replay``, ``cover_replay_wrap``
     - retry_fer, seq_wrap_replay, nak_standby
   * - control flit, which carries only the ACK and credits
     - ``cover_control_flit``
     - ack_only
   * - lost credit update (a damaged control flit)
     - ``cover_control_damaged``
     - credit_update_lost
   * - retrain onto a spare lane
     - ``cover_spare_lane``
     - lane_repair, bringup_rev_skew_dead
   * - width change, and a lane failure within 64 cycles of a width LM
     - ``cover_width_change``, ``cover_lane_fail_width``
     - width_fail
   * - STANDBY entry and wake on each die, both dies waking within 8 cycles
     - ``cover_standby_a``, ``cover_standby_b``, ``cover_wake_a``, ``cover_wake_b``, ``cover_wake_both``
     - pm_residency, wake_same_cycle
   * - Q-Channel accept in SLEEP and in OFF, and deny
     - ``cover_qaccept_sleep``, ``cover_qaccept_off``, ``cover_qdeny``
     - qchan_traffic, qchan_traffic_off, qchan_replay
   * - reset of each domain of each die alone, with traffic in the 2,000 cycles before
     - ``cover_reset_link_a``, ``cover_reset_aux_a``, ``cover_reset_link_b``, ``cover_reset_aux_b``
     - reset_link_a, reset_aux_a, reset_link_b, reset_aux_b
   * - every message opcode on the lanes in each direction (``_ab`` is A to B), with the LM split into credit release and width change
     - ``cover_msg_ar_ab``, ``cover_msg_ar_ba``, ``cover_msg_aw_ab``, ``cover_msg_aw_ba``, ``cover_msg_wc_ab``, ``cover_msg_wc_ba``, ``cover_msg_r_ab``, ``cover_msg_r_ba``, ``cover_msg_b_ab``, ``cover_msg_b_ba``, ``cover_msg_st_ab``, ``cover_msg_st_ba``, ``cover_msg_raw_ab``, ``cover_msg_raw_ba``, ``cover_msg_lm_release_ab``, ``cover_msg_lm_release_ba``, ``cover_msg_lm_width_ab``, ``cover_msg_lm_width_ba``
     - random_mixed (WC), raw_throughput (RAW), reclaim_streaming, reclaim_classes (credit release), width_pairs (width LM), and many rows for the rest
   * - control flit with an ACK only, with a NAK, and one that moves a credit counter; a starved flag and a reclaim request in a header; each in each direction
     - ``cover_ctl_ack_ab``, ``cover_ctl_ack_ba``, ``cover_ctl_nak_ab``, ``cover_ctl_nak_ba``, ``cover_ctl_credit_ab``, ``cover_ctl_credit_ba``, ``cover_hdr_starved_ab``, ``cover_hdr_starved_ba``, ``cover_hdr_reclaim_ab``, ``cover_hdr_reclaim_ba``
     - ack_only, retry_fer, seq_wrap_replay (NAK), random_mixed, reclaim_classes (starved, reclaim)
   * - each class flagged starved when the receiver asks for a reclaim, then sending again after the sender's credit release
     - ``cover_reclaim_rd``, ``cover_reclaim_wr``, ``cover_reclaim_rsp``, ``cover_reclaim_st``, ``cover_reclaim_raw``
     - reclaim_classes (every class, each starved on an empty pool and served after the partner's release), random_mixed, qchan_sleep_both
   * - every bit of CD_ERR_STS read back set on either die
     - ``cover_err_crc``, ``cover_err_retrain``, ``cover_err_link_down``, ``cover_err_proto``, ``cover_err_sb``, ``cover_err_cut_pkt``, ``cover_err_slverr``, ``cover_err_lane``
     - reg_errors
   * - every power transition on each die, from its lane power acknowledgements, ``link_pwr_en`` and the Q-Channel (SLEEP and OFF count only while a Q-Channel request is accepted)
     - ``cover_pwr_active_standby_a``, ``cover_pwr_standby_active_a``, ``cover_pwr_active_sleep_a``, ``cover_pwr_standby_sleep_a``, ``cover_pwr_sleep_active_a``, ``cover_pwr_active_off_a``, ``cover_pwr_standby_off_a``, ``cover_pwr_off_active_a``, ``cover_pwr_active_standby_b``, ``cover_pwr_standby_active_b``, ``cover_pwr_active_sleep_b``, ``cover_pwr_standby_sleep_b``, ``cover_pwr_sleep_active_b``, ``cover_pwr_active_off_b``, ``cover_pwr_standby_off_b``, ``cover_pwr_off_active_b``
     - most rows (STANDBY), qchan_sleep_both, qchan_off_both, qchan_traffic, qchan_traffic_off (from STANDBY), qchan_sleep_awake and qchan_off_awake (from ACTIVE, which keep STANDBY off, so the request meets transmitters at P0).
   * - every width pair in each direction
     - ``cover_width_16_8_ab``, ``cover_width_16_4_ab``, ``cover_width_8_16_ab``, ``cover_width_8_4_ab``, ``cover_width_4_16_ab``, ``cover_width_4_8_ab``, ``cover_width_16_8_ba``, ``cover_width_16_4_ba``, ``cover_width_8_16_ba``, ``cover_width_8_4_ba``, ``cover_width_4_16_ba``, ``cover_width_4_8_ba``
     - width_pairs (every pair), width_policy, width_both
   * - a replay that re-sends a width LM, and a NAK that reaches a receiver discarding after its own CRC error
     - ``cover_replay_lm``, ``cover_nak_discarding``
     - width_replay_lm, nak_cross, seq_wrap_replay
   * - each spare lane carrying a logical lane
     - ``cover_spare_16``, ``cover_spare_17``
     - lane_repair_multi
   * - an exclusive write that passes (EXOKAY) and one that fails (OKAY) at ``s_axi``
     - ``cover_excl_pass``, ``cover_excl_fail``
     - axi_exclusive_pass, axi_exclusive_xmon

Power, reset and register tests
-------------------------------

These tests cover the resets of one domain, the power states, the Q-Channel, the wake causes, the registers and the counters. They live in ``tb_tests_power.svh`` and ``tb_tests_regs.svh``.

Resets
~~~~~~

Every reset test runs AXI, stream and raw flit traffic both ways, then asserts one reset of one die. While a domain is in reset ``tb_top`` checks every cycle that each ready and valid the link domain drives is low, and that PREADY stays low while ``arst_n`` is low. A read and a one-beat packet wait at the ports as the reset ends. The read must be accepted within 8 cycles of the release and answered with SLVERR, the stream beat must wait because ``s_axis_tready`` stays low until the link is ACTIVE again, and an APB read in the first ``aclk`` cycle after the release must complete. The partner must go DOWN and complete everything it had outstanding, and after a reset in ACTIVE it must show LINK_DOWN (unless it left ACTIVE for a retrain first, which the specification exempts), CUT_PKT when the model saw a cut packet and SLVERR when it completed transactions with SLVERR. These tests write TRAIN only once the partner is DOWN, and ``train_linkdown_race`` covers a TRAIN that meets the partner's LINK_DOWN frame. After retraining the loss window closes and new traffic must all arrive.

Exposed wake
~~~~~~~~~~~~

The first-beat figure of a 4 KiB burst in ``pm_residency`` can come out below its awake baseline, because the PHY wake overlaps the staging of the first 16-beat segment. The exposed wake removes that overlap. After the bursty phase the test waits until die A's transmitter is in STANDBY and sends either a single-beat packet with TLAST or a single AR. The figure is its latency to B's ``m_axis`` (or ARVALID at B's ``m_axi``) less the same on an awake link and less the PHY wake time. For example, at seed 2 a beat takes 72 cycles from STANDBY against 41 awake, so it adds 72 - 41 - 32 = -1 cycles, and an AR adds 2. Both figures are printed per wake, and the exposed one is checked against the 16-cycle target at 5 percent load.

Wake causes
~~~~~~~~~~~

``wake_causes`` checks that a transmitter in STANDBY wakes for every cause in the specification and not for a received SYNC. Die A's idle time is one cycle, so it is back in STANDBY between events, and a watcher takes every data flit, duplicate and NAK that the B->A lane monitor sees, adds the lane delay, and requires A to request P0 within 64 cycles when the event meets A in STANDBY. The NAK is made by damaging A's ACK flit. A duplicate that meets A asleep cannot be timed with the replay timer, so die B is kept awake and the lane model sends B's last data flit again in four of B's idle beats (the scrambler is additive and idle beats are zero, so XOR-ing the flit into them sends it unchanged). For credits, B's sink holds a 1 KiB packet while both dies go to STANDBY, and releasing it makes B owe credits: B must wake, and A, which then receives only SYNC and control flits, must stay in STANDBY for 2,000 cycles.

Q-Channel
~~~~~~~~~

The Q-Channel tests count accepts and denies. A request on a quiet link must be accepted, and a deny is an error unless the specification allows it (partner not idle, no answer within QACCEPT, a replay after PWR_REQ). Once accepted, both dies must report the power state, every lane of both dies must request P2 (SLEEP) or P3 (OFF), and ``link_pwr_en`` must be high in SLEEP and low in OFF. The testbench cannot see the clock gates, so it checks instead that no word, SYNC or flit leaves either die for 2,000 cycles. Cycles and entries per transmitter power state are printed. After every exit the link must be ACTIVE again and the next traffic must arrive whole; after OFF the lane monitors must see a fresh training with sequence numbers from zero.

``qchan_deny_queued`` times the initiator's answer timer. Die A's QACCEPT is 2,000 cycles and die B's is 65,535, and B holds a packet at its ``m_axis``, so B would wait 16,383 cycles before a deny and A denies on its own timer. The sideband wire logs every frame at the transmitter's clock edges, and the deny must come no earlier than QACCEPT cycles after the first rising edge of PWR_REQ, less two cycles for the half bit in front of that edge. Every round but the first starts three remote register reads from each die just before the request, so PWR_REQ waits behind REG_RD, REG_RESP and ACK frames, and the test fails unless one round waited at least 100 cycles longer than the first. A PWR_DENY from B ahead of A's deny voids the round.

Races
~~~~~

``train_linkdown_race`` resets the link domain of A and of B in turn under traffic, knows the LINK_DOWN frame by its opcode six bits in, and writes TRAIN on the partner at an offset from the frame's last rising clock edge: 200, 150, 100, 60, 24 and 6 ``aclk`` cycles before it, and 0, 4, 12, 40, 120 and 400 after it. The offset printed is taken when the APB write completes. Both dies keep AUTO_TRAIN, and both must be ACTIVE again within 60,000 cycles without another TRAIN. The reset die's memory answers reads after 3,000 cycles, so the partner has reads outstanding at the loss, and those must end with SLVERR in both directions over the run. Everything else sent before the reset, and all traffic after the loss window, must arrive.

Stale training frames
~~~~~~~~~~~~~~~~~~~~~

Both tests train at x16 with SPARE_EN and AUTO_TRAIN on both dies and write TRAIN on A once the sideband is up. In ``stale_train_reset`` B's ``lrst_n`` falls 1,000 to 1,600 cycles after the last bit of A's first TRAIN_REQ and is held for 20 to 2,000 cycles. The first frame other than ACK that B starts after the reset must be LINK_DOWN, and B must start no TRAIN_REQ or LANE_RESULT until TRAIN is written on it. The test reads CD_LINK_STS of both dies until that write, 8,000 cycles after the release, and LSTATE must be DOWN on B throughout and on A from 1 µs after the end of B's LINK_DOWN frame. Both dies must then be ACTIVE within 20,000 cycles of the write, and traffic after it must all arrive. A frame that starts within 50 ns of the reset is let pass, because the sideband sees the reset a few ``aclk`` cycles late.

In ``stale_train_loss`` every frame of one die, chosen by the seed, is lost from 2,000 to 12,000 cycles after TRAIN, for 5,000 to 40,000 cycles. Both dies must be ACTIVE together within 60,000 cycles of the end of the loss, which covers one training time-out and a training after it. From the moment both read ACTIVE the test runs traffic both ways for 20,000 cycles. Neither die may leave ACTIVE or count a retrain, CD_ERR_STS.LINK_DOWN must stay clear, no ALIGN may appear on the lanes, neither die may start a TRAIN_REQ or LANE_RESULT (a TRAIN_REQ with the link-layer-reset flag is reported on its own), and all traffic must arrive.

``train_ack_race`` trains the same way and then places four link resets of B against a TRAIN written on A, one after another on the same link. In three of them A reads B's CD_ID remotely, and once B's REG_RESP is known by its opcode the test writes TRAIN on A 0 to 100 ``aclk`` cycles later and drops B's ``lrst_n`` at a random point before the last bit of that REG_RESP, for 20 to 2,000 cycles. A's TRAIN_REQ then ends at B after the reset, while B's transmitter is still busy and cannot send LINK_DOWN yet. B's first frame other than ACK after the reset must be LINK_DOWN, and no ACK of A's TRAIN_REQ may start before it when the TRAIN_REQ ended 50 ns (5 ``aclk`` cycles) or more after the reset, because the sideband sees the reset that late at most. A's TRAIN has met the loss, so A must send a TRAIN_REQ with the link-layer-reset flag after the LINK_DOWN, and both dies must be ACTIVE within 60,000 cycles of the write without another TRAIN. The fourth placement, at a position the seed picks, is the control case. B resets 0 to 600 cycles after its ACK of A's TRAIN_REQ, before either die has sent LANE_RESULT, and both dies must then read DOWN for 8,000 cycles after the release (A from 1 µs after the end of B's LINK_DOWN) and be ACTIVE within 20,000 cycles of TRAIN written on a die the seed picks. Traffic both ways must arrive after every placement.

Sideband outage and TRAIN in SLEEP
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``train_sb_outage`` configures both dies as above but writes TRAIN on A at once, before the sideband is up, which leaves B's first TRAIN_REQ late enough for the loss to meet it. It then loses every frame of one die (B in three seeds of four, A otherwise) from 2,000 to 12,000 cycles after TRAIN, for 5,000 to 40,000 cycles. Once the sideband works again the dies must train in step, so both must read ACTIVE in CD_LINK_STS within one training timeout (32,767 cycles) plus 20,000 cycles of the end of the loss, and traffic both ways must then arrive. With ``+RETRAIN`` the link is first brought up as in the stale tests and given some traffic, RETRAIN is written on a die the seed picks, and the frames of one die are lost from 0 to 3,000 cycles after the write for 8,000 to 30,000 cycles. The same bound applies, and neither die may then show CD_ERR_STS.LINK_DOWN, because a retrain is no link loss, while CD_RETRAINS must have moved on both. A failing run prints the training and LINK_DOWN frames of both directions.

``sleep_train_linkdown`` brings the link up with AUTO_TRAIN on both dies and puts it in SLEEP from a die chosen by ``+INITIATOR`` or the seed. TRAIN is written in SLEEP on a die chosen by ``+TRAIN_ON`` or the seed, 500 to 3,000 cycles after both read SLEEP, and 200 to 2,000 cycles later the other die's ``lrst_n`` falls for 100 to 1,000 cycles, so its LINK_DOWN meets a kept TRAIN. The test waits up to 4,000 cycles for the initiator's QACTIVE and then raises QREQn. The kept TRAIN must restart training with the link-layer-reset flag, so both dies must read ACTIVE within 20,000 cycles of QREQn rising, and traffic both ways must arrive after the loss window closes.

Training and register access in OFF
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``off_partner_train`` (``tb_tests_off.svh``) trains at x16 with SPARE_EN and AUTO_TRAIN on both dies, runs some traffic and then puts the pair in OFF from die I (A for seeds 0 to 2 modulo 6, B for the rest). Its partner P acts 500 to 2,000 cycles after both dies read OFF, in one of three ways picked by the seed modulo 3 or by ``+OFF_CASE``:

==========  ===  ===========================================================================
Seed mod 3  Arg  Action on die P
==========  ===  ===========================================================================
0           a    ``arst_n`` pulse of 16 to 31 ``aclk`` cycles, then TRAIN once the sideband is up
1           b    TRAIN
2           c    remote read (CD_RMT_CTRL GO) of CD_ID, CD_LINK_CFG, CD_PWR_CFG, CD_WPOL_CFG or
                 CD_LINK_STS of die I
==========  ===  ===========================================================================

The pair is held in OFF for 5,000 to 60,000 cycles, long enough for a TRAIN_REQ to be sent again several times. Until QREQn rises, die I must keep ``link_pwr_en`` low, every lane at P3, its transmit lanes quiet and QACCEPTn low, and in cases b and c die P must do the same. Neither die may read ACTIVE in that time, and both must read PSTATE OFF except P after its reset. Die I may not acknowledge a training frame while OFF holds its link domain, because the partner reads that ACK as the request taken, and in case a the first frame other than ACK that P sends after its reset must be RESET. The remote read must end within 40,000 cycles while the pair is still in OFF, without ERR and with the value the register map and the test's own writes give (for CD_LINK_STS only ACTIVE clear, PSTATE OFF and SB_UP). In half of the seeds of cases b and c a read is then offered at P's closed port, and I's QACTIVE must rise within 20,000 cycles before the SoC raises QREQn. Both dies must read ACTIVE within 62,140 cycles of QREQn rising. That bound is a training time-out (32,767 cycles) that P's own attempt may reach just as the wake training starts, a whole training (20,000), one sideband retry of 1,536 ``aclk`` cycles for a TRAIN_REQ that waited unacknowledged and 2,000 cycles for the WAKE frame and the PHY's way out of P3. CD_LINK_STS must then show x16 both ways with the sideband up, the lane monitors must see a fresh training, and traffic both ways must arrive with no error response. A wake slower than 20,000 cycles prints the training frames of both directions from the partner's action on.

Random power events
~~~~~~~~~~~~~~~~~~~

``power_storm`` (``tb_tests_power_storm.svh``) throws the events of the directed power tests at the link in random order while AXI, stream and raw flit traffic runs both ways. Both dies train at x16 with SPARE_EN and AUTO_TRAIN, the seed picks QACCEPT (1,024 or 4,096 ``aclk`` cycles on both dies) and whether STANDBY_EN stays set, and the sources, sinks and far memories get random valid gaps, ready rates and read latencies. Each of the eight rounds (``+ROUNDS``) is one event: a SLEEP request (45 percent), an OFF request (20 percent), RETRAIN written on either die (15 percent), or a pulse of 20 to 220 cycles on one die's ``lrst_n`` followed by TRAIN on either die (20 percent). A request comes from either die, on a drained link or with traffic that stops up to 1,500 cycles after QREQn falls. In about a third of the requests RETRAIN is written on either die 0 to 600 ``aclk`` cycles after QREQn falls, if the request is still open then. In half of the SLEEP rounds, until both spares are used, a transmit lane of die A dies during the handshake, in SLEEP or while the link wakes. Traffic is offered again as soon as the state is reached, 0 to 2,000 cycles before the exit, so it waits at the closed ports and may wake the link itself.

A round ends with a drain, and the test checks:

- every beat, flit and transaction through the reference models, so nothing may be lost, duplicated, reordered or changed outside a link-loss window;
- no SLVERR or other error response at either ``s_axi`` except inside the window of a link reset, which closes 3,000 cycles after every source has gone idle on the retrained link;
- after an accept, both dies in SLEEP or OFF (within QACCEPT ``aclk`` cycles of a RETRAIN that landed in the handshake), every lane of both dies at P2 or P3, ``link_pwr_en`` high in SLEEP and low in OFF, and no word on the lanes for 200 to 500 cycles;
- both dies ACTIVE within 20,000 cycles of QDENY after a deny and of QREQn rising after the exit (40,000 from OFF), with a fresh training on the lanes after OFF;
- AXI, stream and raw flit traffic moving again in both directions within 20,000 cycles of every exit, retrain and link reset;
- every dead lane out of B's CD_LANE_STS with both widths still x16, and B's CD_RETRAINS raised in a round in which a lane died;
- no LINK_DOWN in CD_ERR_STS and no TRAIN_REQ with the link-layer-reset flag in a round without OFF or a link reset, and after a link reset both dies DOWN until TRAIN, with LINK_DOWN set on the reset die.

Every Q-Channel request must be answered within six times QACCEPT, and the cycle budget is 100,000 cycles plus 80,000 per round. The test does not judge whether a deny was allowed, so a request on a quiet link may be denied, and it does not time the answers beyond the bounds above. It leaves out ``arst_n``, the width policy, lane failures from die B and counters other than CD_RETRAINS. The power states are compared only once a round has settled. After a deny with a landed RETRAIN the ACTIVE check can pass before the retrain has begun, and that retrain is then bounded only from the exit. The test stops at the end of the round after its first error, so a failing seed probes fewer rounds.

Seeds 1 to 20 were first run once each (78 to 285 s per seed). Together they made 58 SLEEP and 18 OFF requests (27 and 8 accepted), 20 RETRAIN rounds and 26 link resets, with 30 RETRAIN writes landing inside a handshake and 24 lanes killed, and no error response came outside a link-loss window. 14 seeds failed on one check. In each, a transmit lane of A died during an accepted SLEEP handshake, in SLEEP or during the wake, and the wake fell back to a retrain with the lane test that mapped the lane out, but CD_RETRAINS did not change and CD_ERR_STS.RETRAIN stayed clear. cd_trn now counts that fallback on both dies (doc/units/cd_trn.rst). Seeds 1 to 6 are rows of the list, and seeds 7 to 20 stay out of it to keep ``make test`` within its time. In the eight-core ``.ci/run`` of the final tree seeds 2 to 6 pass (248 to 293 s each), among them 4, 5 and 6, which failed on the count before. Seed 1 then failed in round 5, where the lane monitor missed the retrain that a RETRAIN on B started. The monitor counts a training at an ALIGN on physical lane 0 once that lane has reached SYNC, and A's transmit lane 0 had been mapped out in round 3, so it never reached SYNC again. The monitor now also ends a lane's training when the lane reaches P1, where a lane outside the map rests once the link is up. With that, seeds 1 to 6 pass (``make test TEST=power_storm SEED=<n>``), and seed 1 sees its round-5 retrain start 1,350 cycles after the write.

Registers
~~~~~~~~~

The register tests hold their own copy of the map in the specification (address, type, reset value, writable bits). ``tb_regs.c`` includes ``sw/cd_regs.h`` and is compiled into the testbench over DPI-C, so ``reg_header`` compares every address, reset value and field mask of the header with that map, and a mismatch fails the test. The counters are compared with the lane monitors: messages per class from the opcodes of first transmissions, data flits sent (replays included) and accepted (first transmissions), CRC errors from the flits the monitor damaged, NAKs sent and received (less damaged NAK flits), replays, retrains from the trainings seen on the lanes, and wakes from the lane acknowledges. CD_TIMEOUTS is printed but not predicted. PROTO is caused by the lane monitor, which raises one class's credit counter in one header and rewrites that half's CRC (the CRC is affine, so the change is the CRC of the difference), so the partner sends beyond the real grant.

===================  ==========================================================================  ==================================
Test                 What it checks                                                              Expected outcome
===================  ==========================================================================  ==================================
reset_link_a         ``lrst_n`` of die A alone in mid-traffic, as described above                all complete, nothing lost after
reset_aux_a          ``arst_n`` of die A alone, registers of A back at their reset values        as above
reset_link_b         ``lrst_n`` of die B alone                                                   as above
reset_aux_b          ``arst_n`` of die B alone                                                   as above
reset_train          ``lrst_n`` of die B while the link trains, with AXI answered SLVERR         trains again, traffic arrives
reset_sleep          ``lrst_n`` of die A while both dies are in SLEEP, work queued at B          B goes DOWN, answers SLVERR
pm_residency         exposed wake of a single beat and a single AR, per wake                     at most 16 cycles at 5 percent
wake_causes          local work, received data, duplicate, NAK, owed credits; SYNC alone         wakes within 64 cycles; no wake
qchan_sleep_both     SLEEP from die A and from die B in turn, four rounds, quiet link            accepted, P2, nothing lost
qchan_off_both       OFF from each die, full retrain with link-layer reset                       accepted, P3, retrains
qchan_sleep_awake    qchan_sleep_both with ``CD_PWR_CFG.STANDBY_EN`` clear on both dies, so the  accepted, P2, nothing lost
                     request meets transmitters at P0 and SLEEP is entered from ACTIVE
qchan_off_awake      qchan_off_both with STANDBY_EN clear, so OFF is entered from ACTIVE         accepted, P3, retrains
qchan_remote_wake    work at B and at A while A sleeps raises A's QACTIVE                        QACTIVE, read completes OKAY
qchan_partner_busy   packet held at B's m_axis; then A's own read outstanding at the request     denied; then accepted
qchan_replay_accept  SLEEP request at A while A replays                                          accepted after the replay
qchan_deny_queued    SLEEP request at A queued behind remote register frames both ways, with B   deny no earlier than QACCEPT after
                     holding a packet and the larger QACCEPT, so A denies on its answer timer    PWR_REQ began on the sideband
qchan_partner_reset  three SLEEP and OFF requests at A in each of two holds of B's ``arst_n``    each denied by its bound (Power
                     (QACCEPT 1,000, then 2,000), then B released, retrain, traffic both ways    states), nothing lost after
train_linkdown_race  ``lrst_n`` of A or B in turn, TRAIN written on the partner 6 times before   ACTIVE again, SLVERR for reads
                     and 6 times after the end of the LINK_DOWN frame, traffic before and after  outstanding at the loss, all else
                                                                                                 arrives
train_ack_race       TRAIN on A whose TRAIN_REQ ends at B after B's ``lrst_n`` falls while B     no ACK before LINK_DOWN, ACTIVE
                     sends a REG_RESP, three times, and once after B acknowledged it             without TRAIN; DOWN until TRAIN
reg_header           sw/cd_regs.h and cd_reg_defs.vh against the map                             every value equal
reg_access           reset values, RW fields under PSTRB, RO writes ignored, unmapped and        as specified
                     unaligned PSLVERR, first access after ``arst_n``
reg_errors           every CD_ERR_STS bit caused at the top level, CD_ERR_LOG, irq with and      as specified
                     without CD_IRQ_EN, write-one clear
reg_remote           remote reads and writes both ways, rejected addresses (ERR), writes while   as specified
                     BUSY ignored, access during training and around a SLEEP handshake
reg_counters         counters against the monitors after mixed traffic with damaged flits, and   equal, kept
                     kept through a reset of die A's link domain
reg_counters_mixed   the same after random_mixed                                                 equal, kept
reg_counters_fer     the same after retry_fer                                                    equal, kept
reg_counters_lane    the same after lane_repair, with the dead lane's CD_LANE_ERR above zero     equal, kept
===================  ==========================================================================  ==================================

Link tests
----------

The link tests live in ``tb_tests_link.svh`` together with the retry, lane repair, width change and figure tests of ``tb_tests.svh``. They damage the channel on purpose through the lane monitor, read the counters of both dies after the drain and compare them with what the monitor did, and measure the throughput, latency and credit figures of the requirements.

Directed damage
~~~~~~~~~~~~~~~

A test sets these fields of ``lane_ab.mon`` or ``lane_ba.mon``. Each takes effect at the next flit start.

=========================  ==========================================================================
Field                      Effect
=========================  ==========================================================================
``fer``                    corrupt each flit with this probability
``corrupt_kind``           corrupt the next flit of this kind once
``corrupt_burst``          corrupt every flit until the far receiver, as the monitor models it, has
                           judged this many of them
``corrupt_seq``            corrupt the next transmission of the data flit with this sequence number
``corrupt_replay_head``    corrupt the first flit of the next replay
``corrupt_next_data``      corrupt the next data flit
``corrupt_after_nak``      corrupt the first data flit after the next NAK
``corrupt_lm``             corrupt the next flits that carry a width LM (decided at the end of the flit)
``drop_kinds``             bit ``k`` selects flits of kind ``k`` for dropping
``drop_flits``             number of selected flits to drop, -1 until cleared
``drop_ack_from``          drop only flits whose ACK covers this sequence number
``drop_seq``               drop the next transmission of the data flit with this sequence number
``nak_ahead``              turn the idle beat 8 + n beats ahead of the next new data flit into a
                           flit header, so the far receiver NAKs just before that flit and accepts it
``slip_flits``             zero the type byte of this many data flits whose wire byte 64 is zero and
                           byte 128 is not and that are followed back to back (x16 only), so the far
                           receiver frames from the middle of the flit into the next one
``false_start_gap``        turn the fourth beat of this many idle runs of at least twelve beats into
                           a flit start (x16 only)
``false_start_run``        turn the idle beat right before this many back-to-back runs of flits into
                           a flit start (x16 only)
``delay_cycles``,          from the next flit of kind ``delay_kind`` on, send every word that many
``delay_kind``,            cycles late, and end at an idle run that leaves ``delay_idle_min`` idle
``delay_idle_min``         beats on the wire (six by default, so a replay keeps its gap). The delay
                           works on the clear words, so the scramblers stay in step
=========================  ==========================================================================

The raw flit source takes ``zero_byte_pct``, the chance that each byte of a raw flit is zero, so that a test can find flits with the zero bytes a slip needs.

Counters against the monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counters are compared with the far receiver that the monitor frames from the damaged beats (see Lane monitor). ``check_retry_counters`` compares both dies after the drain, and the register counter tests use the same rule for CD_CRC_ERRS:

================  =============================================================================
Counter           Expected
================  =============================================================================
CD_TX_FLITS       data flits the monitor saw leave that die, exactly
CD_RX_FLITS       new (not replayed) data flits of the partner, exactly
CD_CRC_ERRS       windows the die frames in which a CRC field fails, exactly, except that
                  errors after the eighth in a row may be missing (see below). In
                  reg_counters_lane exactly, up to the eighth
CD_NAKS_TX        NAK flits the monitor saw leave that die, exactly
CD_NAKS_RX        windows with good CRC fields that carry a NAK, exactly (a discarding
                  receiver still applies a good control flit)
CD_REPLAYS        at least one if any flit was replayed, at most NAKs received plus timeouts
                  plus retrains
================  =============================================================================

Eight CRC errors in a row make the receiver request a retrain, and the receiver then frames nothing more until data resumes after SYNC, while the monitor frames until ALIGN or zero words arrive from the transmitter. The monitor therefore also counts the failed windows up to and including the one that completes the receiver's run, and reg_counters_lane requires CD_CRC_ERRS to equal that count. The other tests keep the allowance for errors after the eighth. It also checks that every replay follows at least six idle beats. The specification does not say whether the partner of a retrain counts it in CD_RETRAINS, so the tests require one retrain at the die that asked for it and at most one at its partner.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Test (seed, plusargs)
     - What it checks
     - Expected outcome
   * - retry_fer (4, FER=1e-3)
     - 480 packets of 4 KiB each way clean, then again with flit errors both ways (about eight damaged flits each way at 1e-3), and the counters against the monitor. A run in which no flit was damaged in a direction fails, because its goodput would measure nothing
     - nothing lost, goodput at least 90 percent, CD_CRC_ERRS exact
   * - retry_fer (1 to 5, FER=1e-2; 6, FER=1e-2 +WPOL)
     - The same at ten times the error rate, the last with the width policy on. The goodput target is set at 1e-3, so it is only printed
     - nothing lost, counters match
   * - retry_burst (1)
     - Every flit from A to B is damaged, under traffic both ways, until B's receiver has judged eight of them in a row, so B asks for a retrain, and the full replay follows
     - one retrain at B and at most one at A, B's CD_CRC_ERRS equal to the windows the monitor failed less at most those after B's request, CD_ERR_STS.RETRAIN set at B, nothing lost
   * - retry_ack_loss (1)
     - A streams to B. All of B's flits are dropped for 450 cycles, then until A's link leaves ACTIVE
     - first phase at least one timeout and no retrain; second phase exactly eight timeouts, one retrain, nothing lost
   * - model_cases (1, every case; 2 to 6, one case each with +CASE)
     - The five cases of ``dv/tests/cases/model_cases.txt``, read from the file and run in turn, each with its own reset and training
     - the outcome written in the file, and each case must show that it was reached (for example that the LM was replayed on two timeouts, or that a replay was cut short)
   * - lane_repair (9, 10, 11 with FAIL_LANE 6, 0, 15)
     - Die A transmit lane dies under traffic, and the link retrains onto a spare
     - x16, nothing lost
   * - lane_repair_multi (1, FAIL_LANE=3)
     - Three lanes of A die one after another under traffic: the first two use the spares, the third drops A to B to x8 while B to A stays x16
     - widths x16, x16, x8, dead lanes cleared in B's CD_LANE_STS, nothing lost
   * - width_replay_lm (1)
     - A narrows to x8 under light load and its width LM flit is damaged, so the replay from the LM goes out at x16 and switches again
     - LM replayed, x8 afterwards, no retrain, nothing lost
   * - width_both (1)
     - Only B narrows, then only A, then both at once, by thresholds per die, under traffic both ways
     - the directions change independently
   * - width_pairs (1)
     - The width policy steps one direction at a time through every pair of widths while the other stays at x16 (its thresholds never narrow). STANDBY is off, WINDOW is 512 and IDLE 2,048, and X8, X4 and BACKLOG are 30, 12 and 80. Stream traffic from the stepping die runs seven phases: a backlog of 4 KiB packets (x16), 1 KiB packets every 400 cycles (about 5 percent, to x4), every 90 cycles (about 22 percent, to x8), every 400 (to x4), a backlog (to x16), every 90 (to x8) and a backlog (to x16). The monitor counts the switches per pair
     - each phase ends at the width given, which covers x16 to x8 and x4, x8 to x16 and x4, and x4 to x16 and x8 in both directions, nothing lost
   * - width_switch_idle (1, and 1 with +FEC)
     - Both dies run the same stream load at once under the width policy (the width_pairs settings), so both directions go from x16 to x8, x4, x8, x16, x4 and x16 within a few hundred cycles of each other. A 1 KiB packet is also queued at a die whenever its width LM flit leaves, so that data waits at most switches. A watcher reads every transmit lane at the PHY ports beside the lane monitor's clear words and logs each switch: the width LM flit before it, the idle cycles from that flit to the switch SYNC, the lanes carrying SYNC and zero words, when the joining lanes of a widening first carried SYNC, and the idle cycles from the SYNC to the next flit. It also counts the slots queued at each die from the ports, 65 for every 16-beat segment from its first beat at ``s_axis`` less the stream slots that die's new data flits carry on the lanes. That count is never below the backlog cd_pck counts. Each switch is printed with the load of the window before its LM flit, counted as the policy counts it, and the largest queue in the 320 cycles before it. The packet fed at an LM flit often meets a waiting one, so both directions return to x16 by backlog a few times in the medium phases and narrow again a window later. ``+SWITCH_TRACE`` prints every lane of every cycle around each switch as a letter (S SYNC, F flit word, i idle word, z zero word, e electrical idle)
     - at every switch only idle beats and at least 16 of them at the old width from the LM flit to the SYNC, SYNC on 16, 8 or 4 lanes and zero words on those that leave, the joining lanes of a widening synced before the LM flit, and at least six idle beats at the new width after the SYNC before any flit, with at least two switches to x8 or x4 in each direction. Outside the backlog phases every return to x16 needs more than BACKLOG slots queued at its die in the 320 cycles before its LM flit. Each phase ends at the width of ``width_pairs``, or wider only while the policy may still be narrowing after a backlog at that die: x16 up to 640 cycles (a window and 128 cycles) after the queue last exceeded BACKLOG, and x8 up to 1,280 cycles on the way to x4. The seed does not change this test's timing (seeds 1 to 3 give the same switches), so each mode has one row
   * - width_policy (1)
     - 1 KiB packets from A at fixed gaps, twice: every 100 cycles (about 20 percent), every 60 (about 32), every 400 (5), every 150 (13) and every 1,500 (1), then a backlog of 4 KiB packets. STANDBY is off, WINDOW is 512, IDLE is 2,048 so the gaps never reach it, and BACKLOG is 80 slots so that one 1 KiB segment (65 slots) is not a backlog by itself. Both widths are printed from CD_LINK_STS every 100 cycles, with the load of each phase counted from the lane monitor as the policy counts it
     - x8 reached from x16 and kept at 20 percent, x8 kept at 32 percent (under 1.5 times X8), x4 reached at 5 percent and kept at 13 and 1 percent (under 1.5 times X4), no narrowing within a window of the last backlog, x16 within a window of a new backlog
   * - width_fail (1)
     - A lane of A dies one cycle after A's width LM leaves
     - a retrain, the dead lane out of B's CD_LANE_STS, nothing lost
   * - ar_latency (1, and 2 with +WPOL)
     - Three single 64-byte reads after each idle gap of 40, 200, 600, 1,100, 2,500 and 4,000 cycles (the window is 1,024) on an ACTIVE x16 link, AR handshake at A to ARVALID at B less the lane delay
     - at most 24 cycles; both pass with 21 at every gap
   * - rd_throughput (1)
     - The far memory latency is set so that an idle read takes 130 cycles from AR handshake to first R beat at A, then 2,048 reads of 64 bytes with 128 outstanding, and 1,024 with a 4-cycle memory for comparison. For the 2,048 reads the test also prints what the B to A lanes carried, decoded from the flit and message formats: reads per R message, slots in use per new data flit and control flits. It prints the loaded round trip too, from each AR handshake at A to the R beat of that read (matched by ID, in order), leaving out the first and last 128 reads while the link fills and drains, and the mean number of reads outstanding at A's ``s_axi`` from the first R beat to the last. The B to A control flits of the 2,048 reads are counted by cause from the flit logs, taking the first cause that fits: a NAK of B's own, the answer to a NAK or to a starved flag from A that has arrived since B's previous flit, an update of credits (held past the bound when a message of B continues into its next data flit), an ACK that has moved (after the coalescing time or sooner), a poll (B's own starved flag with ACK and credits unchanged) and ``other``. The causes must add up to the monitor's count. Every starved flag either way must be answered, as in source_stall. The decoded reads must add up to the 2,048 returned
     - at least 85 percent of 64 bytes per cycle; passes with 85.4 percent (88.1 percent with the short latency). The lanes carried 3.79 reads per R message and 14.95 of 15 slots per data flit in 584 data flits, beside 15 control flits, of which 14 were credit updates with no message under way and one answered a starved flag. 121.7 reads were outstanding at A on average, the round trip under load was 143.4 cycles on average and 154 at worst, and every starved flag was answered within 13 cycles
   * - rd_throughput (2 with +WPOL, 1 with +WIDTH=8)
     - The same with the width policy on, and with the link trained at x8 (``+WIDTH=8`` sets the width limit). Every read must match the reference memory
     - no target; 85.4 percent with the policy (88.1 with the short latency) and the same lane figures, and 42.9 percent of 64 bytes per cycle at x8 (43.9), with 3.96 reads per R message, 14.91 slots per data flit, 13 control flits and a loaded round trip of 288.5 cycles (346 at worst)
   * - raw_throughput (1)
     - 1,024 raw flits from each die at once at x16, both sinks always ready. The rate is taken at the far ``m_flit`` port between the 512th beat and the 512th beat before the end, so start-up and tail are left out. Every flit is checked by the raw flit reference model for content and order, the count of flits checked and of RAW messages decoded on the lanes must equal the flits sent, and the drain finds nothing missing
     - at least 85 percent of 64 bytes per cycle each way, against a ceiling of 88.2 percent (256 payload bytes in a 17-slot message, 15 slots per 256-byte flit); passes with 88.2 percent each way (80.0 before the raw source went through the message builder and cd_upk sent the RAW header beside the first data beat)
   * - reclaim_streaming (1; 2 with +WREADY=5; 7 with +WREADY=5 +GAP_PCT=20)
     - Die A streams 64 packets of 4 KiB to B at x16. B's sink first takes a beat in 25 percent of cycles for 3,000 cycles, so the ST class borrows from B's pool, then every cycle, while A starts 96 writes of 1 KiB and B's memory takes W beats in 50 percent of cycles (5 with ``+WREADY``). In the third row A's ``s_axis`` leaves out a cycle in five at random, so the stream runs just under the rate the link gives it. WR then waits for credits with the pool empty, so B sets the reclaim request. The test decodes every credit-release LM from A and fails on one that returns ST rows between the first stream beat at A's ``s_axis`` and the later of its last beat there and the last ST header on A's lanes, because ST is not idle then (Classes and credits). It also bounds the gap between ST headers on A's lanes while writes share the link (see below), and every beat and write must arrive as sent. The case must be reached: a reclaim request while A still streams, more than the 19 dedicated ST rows outstanding at that moment, and ST headers beside the writes
     - no ST rows released while ST streams, gap at most 164 cycles, nothing lost
   * - reclaim_classes (1)
     - Each class in turn is kept busy behind a slow consumer while an idle class holds the pool: WR, RD, RAW and ST from A, then RSP from B. Before each of them a stream behind a slow sink (raw flits before ST) leaves its class holding the whole pool, with POOL_CAP at 236 (the largest that keeps dedicated rows plus the cap below 256) and STANDBY off. The slow consumers are a far memory that takes W beats in 5 percent of cycles (WR), ARREADY held low at the far memory (RD), RREADY held low at the die that issued the reads (RSP), a stream sink ready in 10 percent of cycles (ST) and a raw flit sink ready in 5 percent (RAW). The RD phase starts its 128 reads only once B has set the reclaim request, because a stream that has just ended leaves spare ST rows in the pool and RD would otherwise be served by a loan without a reclaim. After 4,000 cycles every consumer runs at full rate again and the drain follows
     - in every checked phase a reclaim request while the class is starved, then that class sending again after the sender's credit release, nothing lost. Seeds 2 and 3 were run once from the same binary and pass
   * - source_stall (1, 2)
     - A's W beats pause for 1,500 cycles after beat 20 of a 64-beat write, then A's stream packet pauses after beat 20, while B streams 4 KiB packets and raw flits to a slow raw sink at A, with STANDBY off. A owes ACKs and ST credits all along, and B's ST and RAW classes starve. Every transfer is checked by the reference models, and no timeout, replay, retrain or NAK may occur
     - ACK at most 56 cycles after its flit reached A's pins, ST credit 56, loan 48 after the first starved flag, B never without ACK progress for the replay timeout. Measured 44, 33 and 13 cycles, 75 cycles without progress. Every starved flag from either die must be answered by a flit of the partner that starts at most 64 cycles after the flagged flit has arrived whole at x16 (80 at x8, 96 at x4), plus the idle beats in front of a replay or after a width LM. On the release RTL the answers took 13 cycles at most from B and 6 from A
   * - starved_answer (1 to 4, each also with +WIDTH=8 and +WIDTH=4, and 1 with +POOL_CAP=0)
     - STANDBY off, POOL_CAP 4 (or the value of ``+POOL_CAP``) and ST_FLUSH 255, trained at the given width. Every class is kept busy both ways behind slow consumers (stream and flit sinks, RREADY, and the far memory's WREADY and ARREADY), then each die's stream pauses inside a packet for 2,000 cycles while both dies' raw flits starve. Each answer is taken from the last word of a flit with a starved flag at the receiver's pins (lane monitor plus the PHY delay) to the first word of that die's next flit at its transmit pins. Any flit counts as the answer for its timing, because every header carries the ACK and credits. The credits are judged in the last flit of that die within the bound (see below)
     - at most 64, 80 or 96 cycles at x16, x8 or x4, answers seen at both dies, no replay, retrain or width change, every transfer delivered, and every flagged class's credits in the answer covering the dedicated rows and the rows the answering die had freed when the flagged flit arrived whole. All 13 rows pass. The worst answers over seeds 1 to 4 are 45, 49 and 37 cycles at x16, x8 and x4 (44, 49 and 37 at seed 1 at both dies), with 795 to 839, 550 to 576 and 386 to 409 answers per die. The least credit margin is 4 rows in every row with POOL_CAP 4, the rows lent to the class, and 0 with POOL_CAP 0, so the check meets the bound exactly there. No row has a reclaim, so no credit release is judged
   * - credit_loop (1)
     - 4 KiB packets one at a time on an idle x16 link (STANDBY off, 14-cycle lane delay, sink always ready). A 4 KiB packet is 260 slots, exactly 65 rows, so its last beat at B's m_axis frees its last row. The loop is taken from that beat to the end of the last flit with a new ST credit arriving at A's lanes. The peak rows held by the stream class under load are printed
     - at most 64 cycles; passes with 27.9 cycles mean and 28 worst, 11 rows held at most
   * - wr_throughput (1, and 2 with +WPOL)
     - 192 writes of 1 KiB from A, W payload at B
     - at least 88 percent; both pass with 90.1 percent
   * - random_mixed (1 to 3 and 5 to 8; 4 to 8 with +WPOL)
     - random_mixed, some seeds with the width policy on
     - all checked
   * - pair_stream_x16 (11)
     - unchanged, at least 90 percent both ways
     - passes with 91.0 percent each way
   * - nak_cross (1)
     - Raw flits back to back both ways at x16 with a replay timeout of 4,000 cycles, and one data flit damaged in each direction at once, so each NAK reaches a receiver that is discarding after its own error. The damage is repeated, up to eight rounds, until one round shows both NAKs arriving into a discard
     - both NAKs of one round met a discarding receiver, counters exact, a replay on each die, CD_TIMEOUTS 0, no retrain, nothing lost
   * - frame_slip (1)
     - Raw flits with half their bytes zero beside AXI and stream traffic. In four rounds A to B and two rounds B to A the type byte of a data flit is zeroed whose wire byte 64 is zero and byte 128 is not and which is followed back to back, so the far receiver frames the window two beats late, from the second half of that flit into the first half of the next
     - every zeroed flit gave a window two beats late, the counters exact (each late window is a CRC error), no retrain unless eight windows failed in a row, nothing lost, duplicated or reordered. One run against the RTL from before the chained second CRC, with the monitor's CRC checks set back to the old format, failed: the late window passed both fields, and die B took payload as a header (the cd_crd checker's ``a_avail_range`` fired about 33 cycles after the first slip)
   * - frame_false_start (1)
     - Mixed traffic in four bursts. In each direction an idle beat's type byte is hit twice in a gap of twelve idle beats and twice right before a back-to-back run of flits
     - every hit gave a false window, the counters exact, no retrain unless eight windows failed in a row, nothing lost, duplicated or reordered

The ST rows outstanding in reclaim_streaming are the rows B granted to ST, taken from B's headers, less the rows A released and the rows B has freed. B frees a row when its last slot has been read, and we count the slots read at B's ``m_axis`` from the ST messages decoded on A's lanes: a message's header and side slots go with its first beat and four data slots with each beat. Beats that B has read from its buffer but not yet offered at ``m_axis`` still count as held, so the peak (120 rows at seed 1) can stand a few rows above the dedicated rows plus ``POOL_CAP``. The gap bound follows from the reset weights. A weight counts messages, so with equal weights of 4 WR may send four largest messages (73 slots each) between two ST messages. With the ST message itself and a B and an LM slot that makes 367 slots, which fill 25 flits, or 100 cycles at x16. We add one credit loop of 64 cycles, the credits requirement, for an ST message that waits for rows of its own, which gives 164 cycles.

starved_answer judges the credits of an answer from the flit logs, the message headers the monitor decodes on the flagged die's lanes, and the handshakes at the answering die's consumer ports: AR and W at ``m_axi`` for RD and WR, R at ``s_axi`` for RSP, ``m_axis`` for ST and ``m_flit`` for RAW. A receiver keeps one partly read head row per class, so it reads each class's rows in order, and a beat handed over at a port has had its slots read. Each class's slot stream is laid out from the decoded headers (header and side slots, then four data slots a beat, and one slot for an AR), so the beats handed over by a cycle give the rows freed by then, the slots up to the end of the last such beat divided by four. The cumulative counters of the answering die's headers are unwrapped from their eight bits, and must never go back. A flit that starts just after the flagged flit has arrived may have been built before the flag was taken, so any flit that starts within the answer bound may carry the answer, and we judge the last of them. Its counter of the flagged class must reach the dedicated rows of ``CD_CRD_ALLOC0`` and ``CD_CRD_ALLOC1`` plus the rows freed by the cycle the flagged flit arrived whole at the answering die's pins. For example, at x16 with the 14-cycle lane delay an ST flag in a flit that starts at cycle 1,000 arrives whole at cycle 1,017, and the last flit of the answering die that starts by cycle 1,081 must grant at least 19 ST rows plus every whole row up to the end of the last beat handed over at ``m_axis`` by cycle 1,017. Freed rows are granted again at once, and a credit release moves the sender's slot count and the receiver's rows on together without taking back a grant, so loans and releases can only raise the counter. Neither enters the bound, and no loan is required, because the pool lends at the receiver's discretion.

The width tests run with ``CD_PWR_CFG.IDLE`` at 2,048 cycles, because an idle time returns a narrowed transmitter to x16. In width_lm_ack_lost the case is reached when B switches to x8, A replays the LM at x16 on two timeouts, and B's NAK carries an ACK covering the LM.

The replay_cut_by_ack case needs an ACK to reach A while A is still replaying flits that the ACK covers. A NAK does not give that, because the replay after a NAK follows the first transmission at the same pace, one NAK path later, so every ACK arrives just after its flit went out again. The test therefore uses A's replay timer. While A sends a burst of 24 raw flits, the lane model holds every flit from B to A and sends idle beats in their place, so no ACK reaches A and its timer runs out after ``CD_RTX_CFG.TIMEOUT`` cycles (256 by default). As soon as the replay shows on the lanes, the held flits are released back to back, ahead of B's newer flits, so their ACKs arrive a few flits into the replay. A warm-up of 48 raw flits first leaves lent credits with A's RAW class, so that the burst keeps enough flits open. If a round shows no cut, the next one releases 4 cycles earlier, counted from the replay time of the first round, down to 64 cycles. A replay counts as cut when it stops before re-sending every open flit and goes on with a new flit, a later replayed flit or idle beats. The case also requires a timeout at A, no NAK from B, six idle beats in front of the replay and no retrain. It does not check when a covered flit may still go out, because the specification gives no reaction time for an incoming ACK.

nak_cross first ran with AXI and stream traffic, whose idle runs of four beats ended a discard before the crossing NAK arrived. It now keeps raw flits going both ways, because back-to-back flits never hold four beats with a zero type byte.

The plusargs ``+WPOL`` (set CD_LINK_CFG.WPOL_EN in tests that train with the default configuration) and ``+CASE`` (run one model case) belong to these tests. Every row was run once with the seeds and plusargs of ``dv/tests/list.txt``, and the results above are from those runs. The figures of the requirements come out as follows.

======================================  ========  ==========================  ==============================================
Figure                                  Target    Measured                    Make target
======================================  ========  ==========================  ==============================================
x16 stream payload, both ways           90 %      91.0 % each way             ``make test TEST=pair_stream_x16 SEED=11``
1 KiB write payload                     88 %      90.1 % (policy off and on)  the ``wr_throughput`` rows of ``make test``
AR latency beyond the lane delay        24        21 (policy off and on)      the ``ar_latency`` rows of ``make test``
goodput at FER 1e-3                     90 %      98.5 %                      ``make test TEST=retry_fer SEED=4 FER=1e-3``
64-byte reads, 130-cycle round trip     85 %      85.4 %                      ``make test TEST=rd_throughput SEED=1``
x16 raw flit payload, both ways         85 %      88.2 % each way             ``make test TEST=raw_throughput SEED=1``
credit loop, idle x16                   64        28 cycles worst             ``make test TEST=credit_loop SEED=1``
======================================  ========  ==========================  ==============================================

FEC option
----------

``+FEC`` sets ``CD_LINK_CFG.FEC_EN`` on both dies before training, and ``+FEC_A`` or ``+FEC_B`` on one of them. Every test that writes ``CD_LINK_CFG`` keeps the bit and the lane-test threshold, and picks its FEC targets from the mode. ``+BER=<rate>`` (``make test ... BER=1e-5``) makes both lane models flip every bit of every physical lane on its own at that rate from reset, idle beats, training words, zero words and SYNC included. The models draw the gap to the next error geometrically, so a low rate costs nothing.

With FEC on, the lane monitor checks the 16 parity bytes of every transmitted flit with an encoder of the testbench's own (``dv/tb/tb_rs.c``) and both CRC fields with the parity bytes zero. At the start of every FEC test, ``tb_rs_galois.py`` checks that encoder and its decoder against galois on 16 flits, so neither expected value comes from the RTL. A model of the far receiver frames and decodes the received windows as the specification describes and counts symbols corrected, windows not corrected, windows dropped and framing losses, and the retry counters are predicted after correction. The directed damage of the retry tests can be made uncorrectable (two symbols in one codeword), so that a NAK still crosses with FEC on. A window with a codeword that cannot be corrected fails like a CRC error even when its CRC fields check out, which happens when both damaged symbols are parity bytes.

====================  ============================================================================
Test                  What it checks
====================  ============================================================================
``fec_ber``           errors from reset at ``+BER`` (1e-5 by default), training to x16 (at 1e-5),
                      stream and AXI traffic both ways through the reference models, goodput
                      against an error-free phase of the same test, the FEC counters, replays and
                      retrains
``fec_type_err``      one bit error in the type byte of a lone flit, four times from alternate
                      dies: corrected, with no replay, NAK or CRC count
``reg_counters_fec``  injected single-symbol and uncorrectable errors, CD_FEC_CORR and
                      CD_FEC_UNCORR on both dies equal to the monitor's counts
``fec_width_flip``    each direction steps through x16, x8, x4, x8, x16, x4 and x16, and at
                      every change one bit of byte 0 of an idle word on lane 0 is flipped, the
                      changes to each width in turn before the switch SYNC (within 12 beats of
                      the width LM flit) and after it (at a beat phase other than 0 at x8 and
                      x4, so the receiver must not open a window); every flip must be placed
                      and reach the far receiver, with at least one before and one after the
                      SYNC at x8 and at x4 in each direction, the switches must pass the checks
                      of ``width_switch_idle``, no retrain, replay, CRC error or NAK,
                      CD_FEC_CORR equal to the model within one symbol per flip before the
                      SYNC (the receiver may read that word at either width). This version has
                      not been run yet
``fec_marker_flip``   six SLEEP and wake rounds with up to four words of skew, and at every
                      other wake one count-field bit of the second to fifth MARKER word on a
                      random lane flipped in both directions; every flip must land, no retrain
``fec_exit_count``    traffic both ways at x16, one symbol error in every codeword of every data
                      flit, then two errors in one codeword of 30 percent of the flits until a
                      receiver's run of eight judged errors asks for a retrain (after 12,000
                      cycles a burst of damaged flits completes B's run); after the retrain
                      CD_CRC_ERRS, CD_FEC_CORR and CD_FEC_UNCORR of both dies equal to the far
                      receiver models, nothing lost. On the release RTL seeds 1 to 7 all fail
                      at B, whose run asked for the retrain, because its FEC counters also
                      took windows after the eighth judged error. At seed 2 B's retrain cut
                      a B-to-A flit after three beats, and A's receiver stayed in data mode
                      for one more cycle and framed a whole uncorrectable window that the
                      model, which then stopped with lane 0 at the transmitter, did not
                      count. The model now leaves data mode by the receiver's rule on the
                      damaged words (see above). The rows are seeds 1, 2 and 5
``fec_count_leave``   traffic both ways at x16, a symbol error in one to eight codewords (by
                      seed) of every data flit and two in one codeword of 5 percent of the flits,
                      then RETRAIN on die B at a seed-chosen time; B's counters equal the windows
                      from A before a clean band of 256 to 320 cycles and count none of the
                      damaged windows that reach B after its transmitter stopped, and A's equal
                      every window from B. ``+NO_BAND`` keeps the damage on through B's exit
                      (see below)
``+FEC`` rows         ``pair_stream_x16``, ``ar_latency``, ``credit_loop``, ``pm_residency`` (at
                      1e-5), ``lane_repair``, ``width_cross``, ``axi_basic``, ``stream_corners``,
                      ``retry_fer``, ``nak_cross``, ``event_sleep_lane`` and ``reclaim_streaming``
                      with FEC on both dies
====================  ============================================================================

``fec_count_leave`` times die B's exit from ACTIVE by the cycle its transmitter stops sending data on logical lane 0, as the B-to-A lane monitor sees it, and logs every window the A-to-B far receiver model decodes with the cycle its last word left A. A window reaches B's pins the lane delay plus its skew plus one cycle later. Once B's transmitter has stopped, every data flit of A takes symbol errors again and 30 percent of A's flits an uncorrectable codeword, until A's transmitter stops too. With the quiet spell the last damaged window reaches B at least 256 cycles before B stops, so B's three counters must equal the model's sums over the windows before the spell. With ``+NO_BAND`` the damage goes on through B's exit, and the windows that reach B's pins in the last 64 cycles before B stops (plus the skew) form a zone in which the framer may stop at any window. B's counters must then equal the sums before the zone plus the sums of the same first windows of the zone in all three counters, so a die that counts a drained window in CD_FEC_CORR or CD_FEC_UNCORR but not in CD_CRC_ERRS fails. The counters are read after the retrain and a drain. On the release RTL seeds 1 to 3 pass with the quiet spell, with 301 to 338 damaged windows reaching B after it stopped and none of them counted. With ``+NO_BAND`` seeds 2 and 3 pass and seed 1 fails at B, which reads CD_CRC_ERRS 23, CD_FEC_CORR 1100 and CD_FEC_UNCORR 24 where the windows before the zone give 23, 1076 and 23 and no prefix of the zone's 15 windows (28 symbols, one uncorrectable window) gives B's figures, so B counted an uncorrectable window in CD_FEC_UNCORR but not in CD_CRC_ERRS. With the FEC counters taking only the windows that the framer frames, all six rows pass.

These figures come from the ``.ci/run`` of the 1.1 tree. A run of the same rows on a testbench built without coverage, which draws different random errors, gave 98.9 % at 1e-5, 92.6 % at 1e-4 and 85.2 and 90.1 % residency with an exposed wake of 11 cycles at worst, and passed every row as well.

======================================  ==========  ================================  ==============================================
Figure                                  Target      Measured                          Make target
======================================  ==========  ================================  ==============================================
x16 stream payload, FEC on              84 %        85.0 % each way                   the ``pair_stream_x16`` row with ``+FEC``
goodput at a bit error rate of 1e-5     95 %        99.1 %, no retrain, no replay     ``make test TEST=fec_ber SEED=3 BER=1e-5``
goodput at a bit error rate of 1e-4     none        91.4 %, no retrain, 22 replays    the ``fec_ber`` row with ``+BER=1e-4``
AR latency beyond the lane delay, FEC   24          23                                the ``ar_latency`` row with ``+FEC``
credit loop, idle x16, FEC on           64          30 cycles worst                   the ``credit_loop`` row with ``+FEC``
STANDBY or deeper, 5 % load, 1e-5       80 %        86.2 % and 90.2 %                 the ``pm_residency`` row with ``+FEC``
======================================  ==========  ================================  ==============================================

At 1e-5 the test corrected 91 and 98 symbols in its error phase, and no window was left uncorrected. At 1e-4 it corrected 919 and 943 symbols, 8 and 12 windows could not be corrected, and each was NAKed and replayed. Neither run counted a framing loss. With FEC on, ``retry_fer`` at a flit error rate of 1e-3 loses no goodput, because the single-symbol damage it injects is corrected (11 and 8 flits, no replay).

Unit testbenches
----------------

Every unit bench lives in ``dv/unit/<unit>``, picks its case with ``+TEST`` and prints ``TEST PASSED`` at the end, like the top-level tests. cd_crd is tested inside the cd_pck bench and cd_axm inside the cd_axs bench. cd_trn has a bench of its own and is also inside the cd_lan bench. Each unit's notes describe its bench in full, and the table below gives the cases that exist.

=========  =====================================================  ==========================================================
Bench      Cases                                                  Design under test
=========  =====================================================  ==========================================================
common     fifo, async_fifo, async_fifo_clocked, ram, sync,       the wrappers of ``rtl/common`` against queue, array and
           rst_sync_hold                                          cycle models, the RAM also with ``+RAM_SCRAMBLE``
cd_upk     random                                                 cd_upk fed by a packer model, every message checked per
                                                                  class
cd_pck     all, join_fair, wrr_order, crd_first_update, crd_poll  cd_pck with a cd_crd on each side and a far receiver model
cd_stm     port_hold, random, quiet_queue_full, quiet_held_beat   cd_stm_tx with the shared stager and message builder
cd_lan     x16, dead, nospare, x8, x4, retrain, reset, standby,   two dies of cd_lan and cd_trn through lane models, with
           standby_eidle, width, sleep_dead, bad_align,           injected bit errors and a reference model of the lock
           bad_ltest, bad_marker, bad_sync, bad_zero, noisy       rule
cd_trn     negotiate, hold, relink, random, lanes                 two cd_trn dies with modelled lanes and sideband
cd_rtx     crc, loop_clean, loop_errors, loop_fer, loop_events,   two cd_rtx through a channel model, and the CRC engine
           loop_nak_rearm, loop_ack_loss, loop_width,             alone, and the receiver alone
           loop_width_lanes, rx_nak_once, rx_fec, loop_cut
cd_axs     loopback, idlist, xmon, loss_full, loss_limits,        cd_axs against cd_axm with a memory model, and cd_stm
           stream                                                 looped back to itself
cd_sbd     random, clean, aux_resets, stale_reg, stale_trn        two cd_sbd back to back, with wire errors and resets in
                                                                  random
cd_reg     regs, link_down, fec, partner_reset, partner_flush     the register map, crossings, counters and remote access
cd_pwr     standby, sleep, off, deny, timeout, work,              two cd_pwr through a sideband model, driven through their
           wake_remote, wake_both, random, wpol, qaccept_time,    Q-Channels
           retrain, wpol_replay, wpol_same_cycle, off_exit,
           sleep_disable, lclk_stop
cd_fec     encode, single, double, parity_crc, b2b, burst,        the cd_fec top (encoder and receiver with its bound
           short_idle, idle, mode_end, random, toggle, reset,     checker) against flits, error patterns and outcomes that
           drain                                                  galois computes
=========  =====================================================  ==========================================================

The newer cases each close a gap that a planted fault or a design change showed.

- ``cd_pck.wrr_order`` gives WR a weight of 3 and ST a weight of 2, keeps long queues of short messages on both with every first beat joined to the last beat before it, and fails when a run of messages from one class differs from its weight (after the first two runs). It fails unless 40 runs are seen.
- ``cd_pck.crd_first_update`` sets every dedicated allocation below a largest message. Both cd_crd instances must owe nothing between reset and the first link initialisation, and after each of three link initialisations the first update must be owed within 100 cycles but not within the coalescing time.
- ``cd_pck.crd_poll`` starves the ST class (two dedicated rows) with a silent partner. A control flit must be owed within four cycles of the configured poll time (64 cycles), and the message must then go out on borrowed rows, after each of three link initialisations.
- ``cd_reg.link_down`` moves the link state from ACTIVE to each other state with the link domain out of reset and checks the LINK_DOWN error bit and its log entry (doc/units/cd_reg.rst).
- ``cd_rtx.loop_events`` is ``loop_errors`` with two more checks: a CRC error after an accepted flit must be answered by a NAK within 1,000 cycles unless the link goes down or a NAK for a gap has gone out since, and corrupted flits must raise the CRC error event.
- ``cd_rtx.loop_width_lanes`` is ``loop_width`` with 50 to 400 cycles between width changes. In both, a beat that goes out wider than a change already reported done is an error.
- ``cd_rtx.loop_nak_rearm`` damages one data flit at a time at x16 on an otherwise clean channel, and in every other episode drops the link in the cycle the CRC error is reported and makes a false flit start after it. A receiver armed by an accepted flit or by a retrain must send a NAK within 19 cycles of its next CRC error.
- ``cd_rtx.loop_ack_loss`` drops every flit of one side while the partner keeps sending. The lost side must replay from its oldest open flit, no sooner than TIMEOUT cycles after the last ACK progress that reached it and no later than TIMEOUT plus 21 cycles after the later of that progress and the first lost flit. At least three such replays must be checked.
- ``cd_rtx.rx_nak_once`` drives ``cd_rtx_rx`` alone with six directed beat sequences of gap flits, CRC errors, control flits and idle beats, and fails when a sequence draws more NAKs than its error runs allow. Before the NAK rearm counted idle beats only, three sequences drew two NAKs.
- ``cd_axs.stream`` runs 60 stream packets and 40 raw flits through cd_stm alone with a drain limit of 20,000 cycles, so a stuck path fails on that limit rather than on the wall clock.
- ``cd_fec`` takes every expected value from the galois Python package (``ReedSolomon(255, 253)`` with 30-symbol messages, version 0.4.12, which ``.ci/run`` installs). The bench runs ``dv/unit/cd_fec/fec_ref.py`` itself through ``$system`` into ``build/test/fec_ref``, then drives the beats and compares every output cycle by cycle. A missing galois fails the row. ``single`` puts an error on every one of the 256 symbol positions, ``double`` puts two in one codeword and checks that none passes as clean and that every miscorrection breaks a CRC field (zlib), and ``mode_end`` ends data mode at every point of an open window. The script sets up the field in galois's pure-Python mode, which needs no numba compile, and switches to numba before it frames a case with 500 symbol errors or more, where pure Python would take longer than the compile. Both modes gave byte-identical reference files for every case of the list.

- ``cd_fec.reset`` resets the link domain 48 times in the middle of traffic, each reset held for two to five cycles, with data mode either kept up or dropped and FEC_EN changed in some of the resets, and drops ``trn_link_up`` for two to six cycles at random on the transmit side, some of them during stalls. Idle beats carry random bytes past the header, so a beat from before a reset that comes out after it fails. Nothing may leave while reset is held, the first window after a reset must take the fast path, and a flit cut at the encoder must be encoded whole when cd_rtx sends it again. The case fails unless a reset falls inside a window and one falls while the correction path is in use. It kills a fault that keeps the correction-path flag (``rx_corr``) set through a reset (m110), which passed ``random``, ``mode_end`` and ``toggle`` at seed 1. The cd_fec rows alone reach 238 of 238 lines and 86 of 86 branches of cd_fec, where before this case they missed the four lines of the ``trn_link_up`` path of ``cd_fec_tx`` that only the top-level rows reached. Keeping data mode up through a reset goes beyond what the top level does, where a link reset also clears data mode.
- ``cd_pwr.retrain`` writes RETRAIN on either die at points of the SLEEP handshake and fails if a die that is not committed goes on, or a committed one retrains.
- ``cd_lan.sleep_dead`` kills a lane of die A in SLEEP (even seeds) or as B starts MARKER on the wake (odd seeds), and the wake must repair onto a spare without a link-layer reset.
- ``cd_lan.standby_eidle`` stops A's transmitter four times while its lanes show electrical idle and noise, so B's receiver must leave sync on ``phy_rx_eidle``. Otherwise it descrambles the noise into beats that the scoreboard rejects.

Current results
---------------

The whole list (305 rows) was run by ``.ci/run`` on a clean clone of the 1.1 tree, on eight cores, with coverage and with the units' bound checkers in the top-level testbench, in 47.4 minutes. 304 rows passed and the known-fail ``rd_throughput`` seed 1 failed (83.4 percent against 85). The 14 FEC rows that were still marked known-fail in that clone passed, and the list now expects them to. Every figure with FEC off is that of release 1.0.1. The new rows are the FEC rows above, the unit cases of cd_trn (its own bench), cd_lan (lane words with bit errors), cd_rtx (``rx_fec``), cd_reg (``fec``), cd_upk and cd_pck with ``+FEC``, cd_pwr (``wpol_replay``, ``wpol_same_cycle``) and cd_axs (``loss_limits``). ``make mutants`` (84 killed, 6 proved equivalent, 2 waived, no survivor), ``make formal`` (39 passed), ``make coverage`` (no problem, 116 cover points reached), ``make lint`` and ``make elab`` ran in the same run. ``wpol_same_cycle`` passes on the 1.0.1 RTL as well, and ``loss_limits`` found no leak there, so both guard against a fault rather than show one.

The stream rows pass in 34 to 39 s each. The design reproduced the beats with TKEEP all zero exactly, as the specification requires, and both directions narrowed and widened at least twice in ``stream_raw_link``. The AXI rows found a fault in the reference model: it listed each 64-byte line of a burst once per beat that touched it, so a WRAP burst that came back to its first line left that line marked unknown and its reads were never compared. The model now lists each line once.

Several failures seen earlier were the testbench. The AXI manager, the stream sink and the reference models counted handshakes in the first cycles, when the ports still hold random values because the flops have not yet seen a clock in reset, so they start counting in the fourth cycle, as the top-level reset check does. For the same reason the bound checkers are switched on after 24 link cycles. The AXI reference model rejected a far W beat that completes before its AW, which AXI4 allows. The credit_loop test measured from the previous round's message. After a reset of one die's own domain, the stream model ran its resync through a packet that the reset die's source had cut and on into the next packet of that TID. reg_errors disabled the link before its packet was open at B's ``m_axis``. The cases are kept in ``dv/tests/cases/failures.txt``.

Design faults found at the top level and fixed: a borrow between classes in cd_crd's parser limit took a row off the RAW class (random_mixed seeds 1, 3, 4 and 5), a retrain taken as link loss by cd_axs, cd_axm and cd_stm, a PROTO error raised for every dropped beat without taking the link down, cd_lan sending no SYNC at a width switch, a replay that an ACK made skip forward without its idle run, ACKs and NAKs ignored while a receiver discarded, a TRAIN or LINK_DOWN race in cd_trn (reset_link_b), the Q-Channel timeout shorter than an OFF round trip, and a stream flush that waited for a beat held in cd_stm_tx's new input register (cd_axs.loopback seed 1). Binding the checkers at the top level found one stale rule, cd_trn's lane power check, which did not know that a narrowed link powers only the lanes under its width.

Coverage
--------

``make coverage`` runs the test list itself. It builds the top-level and unit binaries in ``build/coverage/test`` with Verilator line and branch coverage (``--coverage-line``) and the testbench cover properties (``--coverage-user``), runs every row with its own data file in ``build/coverage/test/coverage`` and then merges the data with ``verilator_coverage``. The testbench code is the same as in ``make test``, which builds without coverage unless ``COVERAGE=1`` is given. The control file ``dv/coverage/coverage.vlt`` turns coverage off in the testbench files (``tb_*``) and in the assertion checkers (``*_chk.sv``), so the figures count RTL only. The merged data must meet these rules:

- Every unit (one directory of ``rtl/``) must reach 90 percent of its lines and 90 percent of its branches, counted over both dies and all unit testbenches.
- A point is left out only by a line of ``dv/coverage/exclusions.tsv``, which gives its reason. An exclusion that matches no point fails.
- A unit below target fails unless ``dv/coverage/known_misses.tsv`` lists it with its figure and reason, in the same way as a known-fail test.
- Every cover property named in the cover point table must be reached, or be listed in ``dv/coverage/known_misses.tsv`` as a known miss with its reason (see Cover points).

No data, a missing tool or a unit without any point also fails the target, and so does a row that fails in the coverage run, although the merge is still judged. Verilator places a line point on every statement block and a branch point on each arm of an ``if`` (the implied ``else`` included) and of a ``case``. A source line is counted once, and is covered when either die or any unit testbench runs it. The only exclusion is ``cd_top.v``, which holds instances and continuous assignments and therefore has no point. ``make mutants`` never uses coverage.

``make coverage`` takes ``TEST``, ``SEED`` and the other row variables of ``make test`` to run part of the list, for example ``make coverage TEST=cd_fec.random``. A part of the list cannot meet the targets of the whole list, so such a run prints its figures for the units it reached with the status ``not judged``, names the units it did not reach, and reports its cover point counts without judging them. It still fails on a missing tool, on missing data, on a failing row and on a malformed exclusion or known-miss file. The first line of its ``summary.tsv`` names the subset. Every data file is deleted at the start of a coverage run, so a merge never mixes runs. A coverage run of top-level rows builds the top-level testbench and must go through a build slot like ``make test``.

The figures below come from the same ``.ci/run`` (known-fail rows included, as in CI), 305 data files in all. Every unit met the target, and all 116 cover points were reached, so no known miss is listed.

========  ===================  ===================
Unit      Lines                Branches
========  ===================  ===================
cd_axm    233 of 235, 99.1 %   123 of 123, 100 %
cd_axs    270 of 270, 100 %    165 of 165, 100 %
cd_crd    171 of 171, 100 %    57 of 57, 100 %
cd_fec    238 of 238, 100 %    86 of 86, 100 %
cd_lan    479 of 479, 100 %    196 of 198, 99.0 %
cd_pck    315 of 317, 99.4 %   118 of 120, 98.3 %
cd_pwr    474 of 495, 95.8 %   157 of 162, 96.9 %
cd_reg    314 of 314, 100 %    127 of 129, 98.4 %
cd_rtx    458 of 459, 99.8 %   189 of 190, 99.5 %
cd_sbd    156 of 156, 100 %    65 of 65, 100 %
cd_stm    175 of 183, 95.6 %   73 of 74, 98.6 %
cd_trn    375 of 381, 98.4 %   141 of 147, 95.9 %
cd_upk    546 of 547, 99.8 %   268 of 270, 99.3 %
common    287 of 287, 100 %    317 of 318, 99.7 %
========  ===================  ===================

The merge and the judging take a few seconds for the 305 data files. The cost of coverage in the builds and runs was measured on an earlier form of the top-level testbench (2 to 7 percent per top-level run) and not again since each test runs in a fork of its own. In a two-core ``.ci/run`` of an earlier tree (195 rows) beside a layout, ``make test`` with coverage took 53 minutes.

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
``+PACKETS``       packets per phase in retry_fer (480)
``+BURSTS``        bursts in pm_residency (24)
``+ROUNDS``        rounds in wake_causes (8) and the Q-Channel tests (4)
``+WATCHDOG``      cycle budget
``+WIDTH``         width limit of rd_throughput (16, 8 or 4)
``+QUEUED``        event_sleep_lane: queue AXI and stream work at both dies in SLEEP
``+WRITER``        event_qchan_retrain: ``initiator`` or ``partner`` only (both)
``+SLOW_PCT``      reclaim_streaming: percent of cycles B's sink is ready in the first phase (25)
``+SLOW_CYCLES``   reclaim_streaming: length of that phase (3,000)
``+WREADY``        reclaim_streaming: percent of cycles B's memory takes a W beat (50)
``+POOL_CAP``      reclaim_streaming: CD_CRD_ALLOC1.POOL_CAP on both dies (reset value)
``+GAP_PCT``       reclaim_streaming: chance that A's s_axis leaves a cycle out (0)
``+RAM_SCRAMBLE``  RAM models load noise into their read register in every cycle without a
                   read, so a reader that relies on held read data fails
``+WAIT_SB``       diagnostic only: wait for SB_UP before writing TRAIN
``+LANE_DUMP``     print raw and descrambled words of lanes 0 to 3 for this many cycles
                   after each SYNC
``+SB_TRACE``,     print sideband frames, lane events, PHY lane 0 states and polled
``+LANE_TRACE``,   register values
``+PHY_TRACE``,
``+POLL_TRACE``
``+FLIT_TRACE``    print every flit the lane monitors decode (``+LANE_TRACE`` prints the
                   first eight)
=================  ================================================================

Planted faults
--------------

``make mutants`` runs ``scripts/mutants.py run``. Each row of ``dv/mutants/table.tsv`` is a deliberate one-line bug with the test that must catch it. The script copies ``rtl/``, ``dv/`` and ``scripts/`` to ``build/mutants/<id>``, applies the row to the copy and runs the test there through ``run_tests.py``. Rows run side by side, half as many as there are cores and at least two, so that one row's simulation overlaps the next row's build. The rows marked equivalent go first, because a proof takes minutes on one core, and one started last could run alone at the end. Then comes one row of each unit bench, so that each bench is compiled once into the empty ccache, and then the rest. A later row of a bench waits until the bench's first row is done, so two rows never compile a whole bench side by side. The test name picks every row of that test in the list, and their seeds run one at a time in list order with ``--stop-on-fail``, because one failing seed is a kill. A row therefore stops at its first failing seed and skips the rest. A row counts as killed only when its test fails its checks. A build failure, a crash or a time-out is reported as such and is not a kill, and the target fails unless every row that runs is killed or proved. ``make mutants`` prints each row's outcome and writes them to ``build/mutants/results.tsv``, and it leaves the status column of the table alone. ``make mutants IDS="m01 m08"`` runs only the rows named.

As soon as a row has its verdict, its copy and its build folder are deleted and only its logs are kept in ``build/mutants/<id>`` (the test logs, the build log and the proof log, with the folder names joined by ``__``). A full run left about 13 GB of copies otherwise and once filled the disk. A row that is neither killed nor proved prints where its logs are. The ccache in ``build/ccache`` is shared by every row and kept, because most of the generated C++ is the same from one row to the next. Verilator writes source paths into the C++, so ``run_tests.py`` names a file list inside the tree by its path relative to the tree. The C++ of two copies then differs only where the mutant changed it.

A row marked equivalent is proved again on every run by its Yosys script in ``dv/mutants/proofs``, in which ``{gold}`` stands for the product and ``{gate}`` for the mutated copy, so a change to the product that breaks the argument fails the target. m21 is proved on the AW queue alone, at the width and depth that each version of ``cd_axm_wr`` declares, which the Tcl half of its proof reads from the RTL. m51 resets the partner's spare flag to 1. The flag is read only while a partner request is held, so its proof checks by temporal induction that both versions agree on every other signal and on the flag whenever a request is held. A waived row carries its reason in the table and is not run, and at most two rows may be waived. m45, for example, adds a write of staging RAM row 3 in the first cycle after reset, which the next flit writes again before the row is read.

The table holds 167 rows over every unit but ``common``, at least four per unit, with seven rows marked equivalent (m04, m05, m21, m31, m51, m77 and m175) and two waived (m25 and m45). A row whose line has moved is applied at the nearest line with the same text, and a row whose line is gone counts as neither killed nor proved, so it must leave the table.

``scripts/mutants.py draw`` adds rows with new ids after the highest in the table. It draws lines with ``shuf``, half of them from control logic (conditions, states, valids and readies inside ``always`` blocks), and changes each with the first operator that alters it, starting from one that rotates with the row: an inverted condition, ``==`` and ``!=`` swapped, a constant off by one, ``&&`` and ``||`` swapped, a term dropped, or an assignment stuck at zero or at all ones. ``--files GLOB`` limits the draw to the files that match and ``--lines`` to line spans such as ``465-494``, so a unit or one block of a file with too few rows can be topped up. Rows m84 to m95, four each in cd_sbd, cd_reg and cd_crd, were placed by hand on lines that carry the retry timer, receive framing, queue room, CRC, register write masks, the error log, counter limits, the link-down rule and the credit owed, poll and reclaim logic. Each uses one of the operators, except m87, which changes the sideband CRC polynomial at both ends. A new row names the unit's own test, or a closer unit case for a few files (``cd_rtx.crc`` for the CRC engine, ``cd_axs.idlist``, ``cd_axs.xmon`` and ``cd_lan.width`` for the width-change block of cd_trn). The cd_trn rows run on the cd_lan testbench, which contains cd_trn.

A row that survives its test points at a gap in the tests, and several unit cases were written for such rows.

=====  ============================  ================================================================
Row    Case                          Fault
=====  ============================  ================================================================
m47    ``cd_axs.loss_full``          the highest write tag hidden from the drain engine, which shows
                                     only when that tag holds the last write of its ID
m53    ``cd_lan.x8``                 a width-change block that starts at x16 instead of the trained
                                     width, caught because a fresh link must run exactly its width
m60    ``cd_axs.stream``             a stream receiver that takes the wrong state after an ST header,
                                     which made ``cd_axs.loopback`` run into the wall-clock limit
                                     instead of failing
m69    ``cd_pck.crd_first_update``   the advertised credit count reset to all ones, so an update is
                                     owed before the first link initialisation
m73    ``cd_pck.wrr_order``          a joined message that uses up the rest of its class's weight
m75    ``cd_lan.standby_eidle``      a receiver that ignores ``phy_rx_eidle``
m78    ``cd_rtx.loop_nak_rearm``     a NAK rearmed only by an idle run, which ``loop_events`` cannot
                                     see because every replay follows six idle beats
m79    ``cd_rtx.loop_events``        a CRC error event that is never raised
m80    ``cd_rtx.loop_ack_loss``      every received header taken as a NAK, which shows as a replay
                                     before the timer has run out
m87    ``cd_sbd.random``             a wrong CRC polynomial in both cd_sbd, which the two ends accept
                                     from each other. The bench now checks every frame on the wire
                                     against the CRC of the specification.
m91    ``cd_reg.link_down``          LINK_DOWN raised for ACTIVE to SLEEP and for nothing else, which
                                     ``cd_reg.regs`` missed because its link reset sets the bit too
m94    ``cd_pck.crd_poll``           a poll timer that never runs, so a starved sender whose partner
                                     sends nothing waits for ever
m183   ``cd_pwr.sleep_skew``         SLEEP entry settled by the first lane to reach P2 or P3, which
                                     hid while every lane of the PHY model took the same time
m173   ``cd_pwr.wpol_idle_edge``     an idle time that ends one cycle late, within the slack of the
                                     width policy's reference model
=====  ============================  ================================================================

m72 is killed by ``cd_pck.join_fair`` and m93 (a receiver that counts rows as owed exactly when none are) by ``cd_pck.crd_first_update``, both cases older than the rows, and m77 is proved equivalent, because its narrower constant is widened to the same value by its context.

Rows m172 to m183 put two faults by hand into each file that had none: ``cd_pwr_lane``, ``cd_pwr_wpol``, ``cd_stm_rawq``, ``cd_sbd_tx``, ``cd_axs_wstage`` and ``cd_upk_hdr``. The cd_stm_rawq rows run on ``cd_axs.stream``, because the cd_stm bench holds only the transmit side of cd_stm. Three rows survived their first test, and a fourth was caught only by chance. For m171 the cd_pwr monitor now checks that the link clock stops only once every lane acknowledges P2 or P3, and ``sleep_skew`` runs the SLEEP and OFF rounds with a PHY that takes 8 cycles plus four times the lane number modulo 4 to enter them. ``wpol_idle_edge`` narrows the link and then leaves gaps of one cycle less than the idle time, which must keep the width, and one gap of exactly the idle time, which must return to x16 at once, at the reset idle time, at the floor of 8 and at random ones. m175 lets the raw receive queue take a beat while it holds 16 words counting the head. It is equivalent, because the two-entry status FIFO behind the queue admits at most two flits (eight beats). Its proof shows that bound by induction over cd_stm_raw, then that both versions of cd_stm_rawq compute the same ready from every state below 16 words, and last that they are the same circuit once the ready is cut. It takes about 20 s. m178 drops the quiet time between sideband frames. It was first killed only by seed 3 of ``cd_sbd.random``, through the room assertion of the cd_trn queue, so the wire monitor of the cd_sbd bench now also checks that every frame starts at least 32 bit times (128 ``aclk`` cycles) after the last falling clock edge of the frame before.

Continuous integration
----------------------

``.ci/run`` is the whole CI. It installs the apt packages it needs when they are missing (``zlib1g-dev``, ``make``, ``python3``, ``coreutils`` and ``ccache``) and galois 0.4.12 from PyPI, checks that the tools of the image are there (Verilator, slang, Yosys with ``read_slang``, Icarus Verilog, SymbiYosys, ABC, yosys-smtbmc and Yices), and then runs these targets in order:

.. code-block:: sh

   make lint
   make mutants
   make formal
   make test
   make elab

A missing package or tool stops the run before the first target. Every target runs even when an earlier one failed, the run prints the minutes of each and the total, and it fails when any target failed. It runs with a fresh empty ``HOME``, so nothing of the user's own setup is used.

``make coverage`` is not part of the run and must be run on its own. It builds and runs the whole test list a second time, with coverage, and it was taken out to keep the run within its limit of 100 minutes on two cores. ``make test`` in CI builds without coverage.

The run was timed with ``taskset -c 0,1 .ci/run`` on a clean clone of the tree, on two cores of the shared eight-core machine, first on the tree before the starved-answer, FEC flip, extra ``fec_ber`` and cd_fec reset rows were added, as below. A layout ran on cores 5 to 7 and top-level testbench builds and unit tests of other work ran on cores 2 to 4 throughout, and the load average sampled every 20 s was between 5.3 and 18.5. The run passed in 93.1 minutes, against the limit of 100. The installs took about 0.4 minutes of it.

==================  =======  ============================================================
Step                Minutes  Result
==================  =======  ============================================================
``make lint``       0.2      pass
``make mutants``    28.6     84 killed, 6 proved equivalent, 2 waived, none left over
``make formal``     3.0      39 passed
``make test``       60.8     304 passed, the known-fail ``rd_throughput`` seed 1 failed
``make elab``       0.1      pass
==================  =======  ============================================================

Most of ``make test`` is the top-level testbench. Its build took 766 s, and the 145 top-level rows add up to 5,081 s of run time, or about 42 minutes on two cores, against 389 s for the 160 unit rows. The longest rows are ``qchan_partner_reset`` (178 s per seed) and ``train_linkdown_race`` (166 s). The unit builds took 5 to 38 s each, because the ccache already held what ``make mutants`` had compiled. The resident memory of the whole run, sampled every 20 s, peaked at 7.2 GB in the top-level build, and the least memory left free on the machine was 5.4 GB. ``make mutants`` left 52 MB of logs in ``build/mutants``.

The same run on a clean clone of the final tree, one commit before the fix of the cd_upk parser proof, took 91.6 minutes beside a layout and netlist builds on the other cores: lint 0.2, mutants 25.0 (90 killed, 6 proved, 2 waived of 98 rows), formal 2.0 (38 passed, and the parser proof failed induction until its fix), test 63.9 (326 passed, the known-fail ``rd_throughput`` seed 1 failed, top-level build 739 s) and elab 0.1. Its largest process held 2.5 GB.

If the run grows, time can best be saved in the top-level build and rows. Every step is kept. The largest cost of the build we found is the size of the testbench's own C++. A top-level build of the current testbench wrote 244 MB of it in 108 files, against 35 MB for the design, and gcc compiles all of it for every build even at ``-O0``. Verilator inlines a task at every call, and the zero-byte loop of ``flit_send`` in ``tb_flit_src`` (64 iterations) is unrolled as well, so each of its 157 inlined calls carries 64 copies of the ``chance`` draw per beat. Counted from the lines that name them and the statements that follow, the inlined ``flit_send`` and ``chance`` code makes up about 90 MB. A ``/*verilator unroll_disable*/`` in front of that loop shrinks a small bench with three calls from 1.47 MB to 0.18 MB of C++ with the same random draws and the same queued beats. It is now in the tree, and the eight-core ``.ci/run`` of the final tree built the top level with it and ran the whole list. That build took 1,738 s on a machine loaded by a layout and netlist builds, so the saving has not been measured.

The second cost was galois. Each ``cd_fec`` unit row runs ``fec_ref.py`` and each top-level row with ``+FEC`` runs ``tb_rs_galois.py``, 39 rows in all, and with numba every one of them compiled the field and the Reed-Solomon code afresh, 10 to 16 s on one core. The galois functions that the field builds on the fly are not cached by numba, so a numba cache folder does not help. Both scripts now start in galois's pure-Python mode. With the cores 6 and 7 of a loaded machine, ``tb_rs_galois.py`` for 16 flits went from 16 s to 3.3 s with the same output, and the 19 distinct ``fec_ref.py`` runs of the list from 260 s to 164 s in all, with byte-identical files. Those two sums were taken one after the other on a machine whose load changed, so they are rough.

Most of the CPU of a top-level row went into the testbench's APB driver. We ran ``random_mixed`` seed 1, ``retry_fer`` seed 2 with ``+FER=1e-2`` and ``pm_residency`` seed 2 with ``+LOAD=5`` from the binary of ``make test TEST=bringup_x16`` under ``perf record``, each pinned to core 6 or 7. The ``transfer`` task of ``tb_apb`` is inlined at each of its 3,379 calls, and Verilator gave every inlined nonblocking assignment to a die's APB signals a set flag and a value of its own, about 30,000 per die, which the die's NBA commit tests on every evaluation. Those tests took 76 to 79 percent of the samples, the rest of the dies (the design and the testbench blocks inside ``tb_die``) 12 to 13 percent, the monitors, lane models and reference models about 2 percent, and the Verilator runtime 5 to 6 percent. A driver that wrote the next bus values with blocking assignments and made the nonblocking assignments from one ``always`` block on an event was tried. With it Verilator alone ran for more than 48 minutes of CPU on the top level without finishing, against 479 s for the same tree with the task as it is (``verilator --cc`` with the flags of ``make test``), so that driver is not in the tree and the cost stays. Ten rows (``axi_basic`` 1, ``random_mixed`` 1 and 4 ``+WPOL``, ``retry_fer`` 2 ``+FER=1e-2``, ``model_cases`` 2, ``lane_repair`` 9 ``+FAIL_LANE=6 +FEC``, ``stream_corners`` 1, ``axi_stress`` 1, ``credit_loop`` 1 ``+FEC`` and ``pm_residency`` 2 ``+LOAD=5``) took 321 s of CPU (user and system), 13 to 84 s each, all passing. The cold build of that binary and its ``bringup_x16`` row took 2,326 s of CPU, 561 s of it in Verilator, which wrote 246 MB of C++ in 178 files.

Unit benches compile at ``-O1`` rather than Verilator's ``-Os``. Without ccache, the cd_axs bench took 57.7 s of CPU against 65.2 s and the cd_lan bench 83 s against 116 s, and ``cd_axs.loopback`` seed 2 ran in 0.71 s against 0.93 s. With that and the wait of a bench's later mutant rows for its first row, ``make mutants IDS="m01 m18 m37 m66 m67 m68 m70 m71 m92 m95"`` (the cd_pck rows) took 139 s of CPU against 210 s, and the 12 cd_lan rows (``m06 m08 m11 m36 m38 m39 m50 m51 m52 m74 m76 m77``, two of them proofs) 526 s against 683 s, each with an empty ccache on two cores of a loaded machine (6 and 7, and 4 and 5 for the cd_lan rows after the change) and with the same outcome for every row. CPU time is the measure here because other work shared the machine.

With the row times of the last eight-core run scaled by the CPU that the ten rows above took (0.41 of their time there), the top-level rows need about 180 minutes of CPU. A driver that removes the APB cost without slowing Verilator down would leave about 40, and a two-core ``.ci/run`` of about 90 minutes, which is a projection for a change that is not in the tree.
