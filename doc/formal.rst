Formal proofs
=============

We prove with SymbiYosys the properties that simulation misses most easily: FIFO order and occupancy, credit conservation in cd_crd, the freeing of replay entries in cd_rtx, the alternating bit of the sideband, the answers cd_reg owes the partner, the Q-Channel handshake, the write queue bound of the cd_upk parser and the kept TRAIN of cd_trn. Each proof has a harness in ``dv/formal`` that instantiates one RTL module, drives its inputs only as the interface allows, keeps a small reference model beside it and states properties about the module's ports. The RTL is read unchanged with Yosys ``read_slang``, and the bound checkers are not part of the proofs.

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` and then simulates the same harnesses in Verilator. A task passes only when SymbiYosys reports PASS. FAIL, UNKNOWN (an induction that did not close), ERROR, a missing tool and a run past five minutes are all failures, and the run ends with a line ``N passed, N failed``. Results and counterexample traces land in ``build/formal/<file>_<task>``, for example ``build/formal/cd_crd_tx/engine_0/trace.vcd``.

Writing the properties
----------------------

Every property is one Boolean expression. The macros in ``cd_fv_defs.svh`` turn it into an immediate assertion for the proof, which is checked on the current cycle and keeps k-induction short, and into a concurrent ``assert property`` with ``disable iff`` for simulation. The two FIFO harnesses write their properties directly as clocked one-expression assertions, which both tools accept.

Inputs that the interface constrains are shaped in the harness rather than assumed. For example the cd_crd harness drops a charge that exceeds ``crd_pck_avail``, and the cd_rtx harness contains a small cd_pck that offers beats 0 to 3 in order and holds each one until it is taken. The only assumptions are that every proof starts in reset, that the cd_crd class tasks take the helpers proved by ``rx_base`` as given, and, in one cd_rtx task, the x16 beat rhythm (see below). Configuration inputs are loaded while reset is asserted and held afterwards, as the unit descriptions require.

Data order is checked by tracking. A free input ``pick`` chooses a transfer at the moment it is accepted, the harness records its data and position, and the property compares the output when that position comes out. Because the solver may pick any transfer, a proof covers every one of them.

Induction helpers
~~~~~~~~~~~~~~~~~

Properties about ports alone are seldom inductive. The cd_crd and cd_rtx harnesses therefore add helper assertions, named ``h_*``, that tie the reference model to registers inside the unit, for instance that ``u_dut.tx_acked`` equals the harness's own cumulative ACK. They only restate what the unit descriptions say those registers hold, and they are proved together with the port properties, so a helper that fails is a real finding. Helpers exist only under ``FORMAL`` and do not run in simulation.

cd_fifo
-------

The harness tracks its own occupancy and two transactions, the second pushed after the first. A second instance of the FIFO sees the same inputs, except that in one free cycle its ``out_ready`` differs. We prove at ``DEPTH`` 1, 3 and 4 with ``WIDTH`` 4.

========================================  ===================================================
Property                                  Meaning
========================================  ===================================================
``a_count``                               ``count`` equals the reference occupancy
``a_no_overflow``                         ``in_ready`` is low when the reference FIFO is full
``a_no_underflow``                        ``out_valid`` is low when the reference FIFO is
                                          empty
``a_full_ready``, ``a_empty_valid``       no stall while there is room or data
``a_first_data``, ``a_second_data``       each tracked transaction leaves with the data it
                                          entered with, at the position the reference
                                          predicts
``a_second_after_first``                  the second one never leaves before the first
``a_tracked_held``                        a tracked transaction stays inside the occupied
                                          part
``a_ready_independent``                   ``in_ready`` is equal in both instances in the
                                          cycle in which only ``out_ready`` differs
========================================  ===================================================

cd_async_fifo
-------------

The proof runs with ``multiclock on``, so ``wclk`` and ``rclk`` toggle freely against each other. Both sides start in reset, and later resets of either side are free. Because a reset of either side empties the FIFO at once, the harness clears its push and pop counts whenever either reset is low. Counts run modulo four times the depth, and one tracked push is compared when its pop count comes round.

=====================  ============================================================
Property               Meaning
=====================  ============================================================
``a_fill_range``       pushes minus pops never exceed the depth
``a_no_overflow``      no push is accepted while the FIFO holds ``DEPTH`` entries
``a_no_underflow``     no pop is accepted from an empty FIFO
``a_tracked_data``     the tracked entry leaves with its data, in push order
=====================  ============================================================

``ADDR_W`` 1 (two entries) is proved. ``ADDR_W`` 2 did not finish within five minutes with ``abc pdr``, so it is checked by ``abc bmc3`` to a depth of 28 solver steps. In this mode a step is one instant of either clock, so the bound covers at most 14 rising edges of each clock.

cd_crd
------

On the sender side the harness keeps, per class, the slots it expects to be available: four per granted row, less every charge and every released row. A release LM is charged in the cycle before it appears on ``crd_pck_lm_*``, so the harness subtracts it when the LM first shows. Headers are shaped so that the partner never grants more than 1,020 slots beyond use, which is the limit in the unit description (cd_crd credit counters, Limits).

On the receiver side the harness counts, per class, the outstanding grant (cumulative grant less rows freed and rows released) and the rows occupied. Rows arrive only against unused grant, a row is freed only after it arrived, and a release returns only unused grant. Configuration is free within the documented limits: the dedicated rows fit in 187, and dedicated rows plus ``cfg_pool_cap`` stay below 256 per class.

==========================  ===========================================================
Property                    Meaning
==========================  ===========================================================
``a_avail_model``           ``crd_pck_avail`` equals four times the granted rows less the
                            slots used and released
``a_avail_not_negative``    the sender never uses more slots than four per granted row
``a_grant_covers_buffer``   the outstanding grant is never below the occupied rows
``a_grant_forward``         each step of ``crd_rtx_credits`` is forward and at most the
                            allocation plus the pool cap
``a_grant_cap``             the outstanding grant stays within the allocation plus the cap
``a_grant_fits_buffer``     the outstanding grants of all classes together are at most 187
                            rows, the 192-row buffer less one head row per class
``a_upk_limit``             ``crd_rtx_credits`` less ``crd_upk_limit`` equals the rows
                            released since initialisation. The sender charges released
                            rows as used and never sends them, so counted in rows
                            started the parser admits exactly the unused grant
==========================  ===========================================================

The tasks split the work. ``tx`` proves the sender properties. ``rx_base`` proves the configuration, loan cap and link-down helpers, and ``rx_class0`` to ``rx_class4`` take those as assumptions and prove each class's receiver properties except ``a_upk_limit``. ``rx_limit`` takes the same assumptions and proves ``a_upk_limit`` for all five classes in a few seconds. Inside the class tasks the same property made each induction three times slower. Counting only the loaned rows of a release into the parser's offset, instead of all released rows, fails ``rx_limit``. ``a_grant_fits_buffer`` adds the five classes together, and neither k-induction nor PDR closed within several minutes on that sum, so ``rx_sum`` checks it by bounded model checking to depth 6 at the reset allocation (RD 1, WR 19, RSP 17, ST 19, RAW 5, cap 96). Depth 6 covers reset, link initialisation and four cycles of lending and release. The pool conservation it rests on is asserted in the cd_crd bound checker, and the Verilator run below reaches 187 outstanding rows.

cd_sbd
------

We prove the sequence bit of the sideband frames. Serial frames take 256 ``aclk`` cycles each, far too deep for a proof, so the task cuts the wire ends with Yosys ``cutpoint``: the receiver's frame outputs, the serializer's ready and the outputs of the two ``cd_async_fifo`` towards cd_trn become free inputs. Any frame can then arrive in any cycle with any CRC, and the serializer takes frames whenever it likes, which covers every wire behaviour and more. ``lclk`` is tied to ``aclk``. The only assumption beyond reset is that no client hands over the RESET opcode, which only cd_sbd sends.

The harness keeps the reference of the specification's rules: our RESET is acknowledged by an ACK with bit 0 and opcode RESET, a frame taken from a client gets the bit of the next new frame, an ACK with its bit and opcode completes it and flips the next bit, and the partner's RESET sets both the outstanding frame's bit and the next bit to 0 and drops an outstanding REG_RESP (one taken in that cycle too).

=====================  ===================================================================
Property               Meaning
=====================  ===================================================================
``a_reset_first``      before our RESET is acknowledged only RESET goes out, with bit 0
``a_frame``            after it every data frame is the outstanding frame, opcode and
                       payload unchanged, so a retry repeats the frame
``a_seq``              every data frame carries the reference bit, so new frames
                       alternate and the first after either RESET uses 0
``a_retry_repeats``    a transmission of a frame already sent repeats the bit of the one
                       before, or uses 0 if the partner's RESET came in between
=====================  ===================================================================

Helpers ``h_*`` tie the reference to ``sbd_up_q``, ``sbd_out_*`` and ``sbd_tx_seq``, and k-induction closes at depth 2. With ``abc pdr`` and no helpers the proof did not finish in five minutes. With the bit flip on an ACK removed from cd_sbd, the helpers fail, and without the helpers ``a_seq`` fails by bounded model checking at step 5. The cover task reaches a second frame with bit 1, a retry, a retry after the partner's RESET, and the drop of an outstanding REG_RESP and of one taken in the cycle of that RESET. With either drop removed from cd_sbd, ``h_outstanding`` fails.

cd_reg
------

We prove that cd_reg never answers the partner without being asked. The harness counts the partner's REG_RD and REG_WR taken since its last RESET (``sbd_reg_flush``) less the REG_RESP frames handed to cd_sbd, and every input is free, APB and the sideband handshakes included. ``lclk`` is tied to ``aclk``, and the outputs of the four ``cd_reg_xfer`` crossings on the ``aclk`` side are cut, so a counter value can come back in any cycle, even when none was asked for, and the link-domain half drops out of the model.

=====================  ===================================================================
Property               Meaning
=====================  ===================================================================
``a_answer_owed``      a REG_RESP leaves for cd_sbd only while the count is above zero,
                       except in the cycle of the RESET, when cd_sbd drops it
``a_owed_bound``       no request is taken while three answers are owed
=====================  ===================================================================

The helpers say that each answer owed sits in exactly one of the slot, the answer register and the message register, that a counter read for the partner waits only for a request in the slot with no answer ahead of it, and that our own request message never carries the REG_RESP opcode. k-induction then closes at depth 2. Each of the planted faults m119 to m122 fails the proof (checked by hand on copies). The cover task reaches three answers owed at once, a flush with an answer in the message register, and a flush while a counter read for the partner is out.

cd_pwr_qch
----------

The harness drives QREQn as a legal AMBA Q-Channel controller: it may fall only while QACCEPTn is high and QDENY low, and rise only while QACCEPTn is low or QDENY high. The other inputs (quiet and asleep reports, link state, sideband messages and their handshakes, the configuration) are free in every cycle. Each property compares a change of an output with QREQn in the cycle before, because a controller may move QREQn as soon as it sees the answer.

=======================  ================================================================
Property                 Meaning
=======================  ================================================================
``a_accept_xor_deny``    QACCEPTn low and QDENY high never together
``a_accept_fall``        QACCEPTn falls only while QREQn is low
``a_accept_rise``        QACCEPTn rises only once QREQn is high again
``a_deny_rise``          QDENY rises only while QREQn is low and QACCEPTn high
``a_deny_fall``          QDENY falls only once QREQn is high again
``a_reset_run``          the first cycle after reset is Q_RUN (QACCEPTn high, QDENY low)
``a_work_qactive``       ``qch_work`` in a cycle of SLEEP or OFF (``qch_deep``) raises QACTIVE
                         two cycles later if the die is still there in the next cycle
=======================  ================================================================

``abc pdr`` proves these without helpers. A fault that also raises our own QDENY when we deny the partner's request was found (``a_deny_fall``, step 15). ``a_work_qactive`` fails when QACTIVE follows only the partner's WAKE (checked by hand on a copy). The cover task reaches an accept, a deny, the exit from Q_STOPPED and QACTIVE raised by work while QACCEPTn is low. ``cd_pwr_chk`` runs the four transition properties as concurrent assertions in the cd_pwr unit testbench and every top-level test, and ``cd_sbd_chk`` does the same for the cd_sbd properties.

cd_upk parser write queue
-------------------------

The parser of cd_upk stages slots per class and queues whole rows for the receive buffer, which takes one row a cycle. The queue has four entries, and nothing but this bound keeps a beat from overwriting a queued row. The harness drives ``cd_upk_prs`` with beats in flit order (beat 0 to 3, one flit after another) and free data, so every header and every fill of the staging rows can occur.

======================  ================================================================
Property                Meaning
======================  ================================================================
``a_wq_bound``          the write queue never holds more than four rows
``a_wq_weight``         four slots for every queued row plus the slots staged in every
                        class stay within 19, because a beat brings four slots and the
                        queue drains a row a cycle
``a_fill_port``         the fill at the buffer port equals the fill register
======================  ================================================================

``a_wq_weight`` is the helper that makes the bound inductive, and smtbmc proves both by k-induction at depth 3. The weight counts the fill at the port, which the parser drives from an inverted copy of its fill register for timing, so ``a_fill_port`` ties the copy to the register. Without it induction starts from a copy that disagrees with the register and fails at step 0. ``abc pdr`` did not finish in five minutes without the helper. With the bound set to two rows the proof fails at step 9, so the property is not vacuous.

cd_rtx
------

We prove at the ports of ``cd_rtx_tx``. At the ports of ``cd_rtx`` a received ACK exists only inside a flit with two correct CRC fields on the lane beats, which leaves the solver no practical way to produce one. ``cd_rtx_tx`` takes the ACK from the receiver as ``rx_hdr_valid`` and ``rx_hdr_ack``, and the harness leaves these free, so any ACK value can arrive in any cycle. The other inputs are free too, apart from the cd_pck rules in the unit description (cd_rtx retry unit, Rules at the unit boundary).

The harness numbers payloads as cd_pck hands them over and keeps its own last accepted ACK, which moves only for an ACK inside the open window. It watches the wire: a cycle with ``lan_rtx_ready`` high is one beat slot, an empty slot ends any flit, and the sequence number and kind come from beat 0. It tracks one byte of one payload beat and retires it once acknowledged, because its sequence number returns 256 flits later.

======================  ================================================================
Property                Meaning
======================  ================================================================
``a_window``            at most 32 flits are open
``a_replay_payload``    every transmission of an open flit, first or replay, carries the
                        payload it was taken with, so no replay entry is reused before
                        a cumulative ACK covers it
``a_seq_open``          every data flit leaves with a sequence number that was open when
                        it entered the pipeline three slots earlier
======================  ================================================================

Together ``a_replay_payload`` and ``a_seq_open`` show that the flit sent with sequence number ``s`` carries the ``s``-th payload from cd_pck, so the open entries hold consecutive sequence numbers.

``x16`` proves these by k-induction at depth 8 under the assumption that ``lan_rtx_ready`` is high in every cycle while the link is up, as at x16. With the x8 and x4 rhythms a beat can wait in the pipeline for several cycles, and the induction would need helpers for every pipeline stage. ``any_rhythm`` therefore checks the same properties with ``lan_rtx_ready`` free by ``abc bmc3`` to depth 16, which covers about four flits. The window limit and replay after a full window are reached only in the unbounded task and in simulation. That a replay resends every open flit (nothing lost) is not proved here. It is checked by the cd_rtx unit testbench and the Murphi model of the retry protocol.

cd_trn
------

We prove the rules of the kept TRAIN (``trn_keep``), the ACK notice that cd_sbd passes on, and that a die leaves REQ only with its own request of the current epoch sent. Every input of cd_trn is free, the messages from cd_sbd included, so a notice can carry any epoch and arrive in any cycle, even before any TRAIN_REQ went out. The counters that only pace training (the step timer, ``trn_wait``, the wake limit, ``map_lane`` and the lane settle count behind ``trn_lanes_ready``) are cut, so a time-out, the end of ALIGN, MAP or MARKER and the lanes being ready can come in any cycle. A cut only adds behaviour, so what is proved here holds for the unit as it is. The expected behaviour is that of the specification (Training) and the cd_trn unit notes (Link-layer reset and link loss).

========================  ==================================================================
Property                  Meaning
========================  ==================================================================
``a_keep_fall``           the flag falls only on a notice of the current epoch while
                          training, when the partner's request completes REQ, on reaching
                          ACTIVE, or when DISABLE or a fatal error takes the die DOWN
``a_keep_write``          TRAIN sets the flag, unless DISABLE comes in the same cycle or
                          that cycle completes REQ or reaches ACTIVE
``a_keep_notice``         a notice of the current epoch while training clears the flag,
                          unless TRAIN is written in the same cycle
``a_keep_req``            the flag is clear once REQ has completed
``a_keep_active``         the flag is clear while ACTIVE
``a_loss_kept``           LINK_DOWN or RESET with the flag set, or with TRAIN in the same
                          cycle, restarts at PLL with the flag still set, the
                          link-layer-reset flag set and LSTATE WAIT_PLL, not RETRAIN
``a_loss_down``           every other loss, and DISABLE, goes DOWN with the flag clear
``a_loss_epoch``          that restart keeps the epoch of a training under way and takes
                          the next epoch from DOWN, ACTIVE or SLEEP
``a_req_epoch``           REQ completes only once a TRAIN_REQ of the current epoch has been
                          queued since the last step end
========================  ==================================================================

The ``prove`` task leaves TRAIN free in every state, SLEEP, the wake and the cycle in which ACTIVE enters SLEEP included. With the helpers ``h_state`` (a legal state code), ``h_keep`` (the flag is clear in DOWN and ACTIVE) and ``h_req_sent`` (in REQ a TRAIN_REQ of the current epoch has been queued in the step) k-induction closes. We run it at depth 6 rather than 3 so that the base case reports a planted fault in the first steps of training with a trace from reset instead of a failed induction.

ACTIVE is first reached at step 14, so SLEEP lies deeper than that base case. The ``wake`` task therefore lets TRAIN be written only in SLEEP, during a wake or as ACTIVE enters SLEEP, and checks the same properties by bounded model checking to depth 20.

The planted faults m146, m148 and m156 to m159 each fail the ``prove`` task by a trace from reset at step 3 (checked on copies), through ``a_keep_fall``, ``a_keep_notice``, ``a_loss_down`` or ``a_loss_kept``. m160, which leaves REQ on a newer epoch without our request of it, fails ``a_req_epoch`` at step 5. m162 (a loss in SLEEP goes DOWN) and m163 (that loss keeps the epoch) pass the base case of ``prove`` and fail its induction, and the ``wake`` task fails them at step 16 through ``a_keep_write`` and ``a_loss_epoch``. The step timer is cut, so its restart at PLL (m161) is checked only by ``a_timer_start`` in ``cd_trn_chk``. ``cd_trn_chk`` holds the same properties as concurrent assertions in the cd_trn unit testbench and every top-level test. The cover task, at depth 22, reaches a notice that clears the flag, a restart from a loss with the flag set, the flag cleared by the partner's request, a loss after the notice, REQ going back to PLL on a newer epoch, ACTIVE, and a restart from a loss with the flag set in SLEEP (step 16) and during a wake (step 17).

Simulation of the harnesses
---------------------------

``cd_fv_tb.sv`` instantiates the harnesses of cd_fifo (at depths 1, 3 and 4), cd_async_fifo (at ``ADDR_W`` 1 and 2), cd_crd and cd_rtx_tx and drives the free inputs at random, with resets of the link domain and of either FIFO side now and then, ``lan_rtx_ready`` switching between the x16, x8 and x4 rhythms, and ACKs that come often or seldom. All port properties run there as concurrent assertions. The cd_sbd harness needs its cut points to see frames at all, so it is left out, and so are the cd_reg, cd_pwr_qch and cd_trn harnesses. Their properties run instead as concurrent assertions in ``cd_sbd_chk``, ``cd_reg_chk``, ``cd_pwr_chk`` and ``cd_trn_chk``, in the unit testbenches and every top-level test. The run fails if a tracked transaction never left a FIFO, no credit release happened, no tracked replay beat was sent, or the replay window never reached 32 flits.

Results
-------

Measured with ``make formal`` (two tasks at a time, Yosys 0.69, Verilator 5.052) on the shared build machine with other jobs running, with 26 passed and 0 failed. The table keeps the times of an earlier run, except for the cd_upk and cd_trn tasks. Times changed by a factor of up to ten between runs with the load from other jobs, and in the last run ``cd_async_fifo a2`` took 203 seconds and ``cd_crd tx`` 115. In an earlier run under the heaviest load ``cd_crd rx_base`` and ``rx_class0`` ran past the five-minute limit and failed, and they passed in about 40 seconds each when run again alone.

===============================  ======================  ========================  =========
Task                             Engine                  Result                    Time (s)
===============================  ======================  ========================  =========
cd_fifo d1, d3, d4               abc pdr                 proved                    2, 3, 6
cd_fifo cover                    smtbmc yices            all covers reached        1
cd_async_fifo a1                 abc pdr                 proved                    39
cd_async_fifo a2                 abc bmc3                bounded, depth 28         60
cd_async_fifo cover              smtbmc yices            all covers reached        3
cd_crd tx                        smtbmc yices, k = 1     proved                    3
cd_crd rx_base                   smtbmc yices, k = 1     proved                    7
cd_crd rx_class0 to rx_class4    smtbmc yices, k = 1     proved                    16 to 21
cd_crd rx_limit                  smtbmc yices, k = 1     proved                    2
cd_crd rx_sum                    smtbmc yices            bounded, depth 6          9
cd_crd cover                     smtbmc yices            all covers reached        3
cd_rtx_tx x16                    smtbmc yices, k = 8     proved (x16 rhythm)       40
cd_rtx_tx any_rhythm             abc bmc3                bounded, depth 16         43
cd_rtx_tx cover                  smtbmc yices            all covers reached        62
cd_sbd prove                     smtbmc yices, k = 2     proved (wire ends cut)    1
cd_sbd cover                     smtbmc yices            all covers reached        3
cd_reg prove                     smtbmc yices, k = 2     proved (crossings cut)    4
cd_reg cover                     smtbmc yices            all covers reached        3
cd_pwr_qch prove                 abc pdr                 proved                    4
cd_pwr_qch cover                 smtbmc yices            all covers reached        7
cd_upk_prs prove                 smtbmc yices, k = 3     proved                    4
cd_trn prove                     smtbmc yices, k = 6     proved (timers cut)       7
cd_trn wake                      smtbmc yices            bounded, depth 20         12
cd_trn cover                     smtbmc yices            all covers reached        14
Harnesses in Verilator           200,000 cycles, seed 1  passed                    89
===============================  ======================  ========================  =========

The Verilator time is from a run that included the build. The run itself takes about 2 seconds.

Faults injected by hand into copies of the RTL were caught as follows, which shows that the properties are not vacuous: a FIFO full flag that never sets, ``in_ready`` that follows ``out_ready`` and a wrong read pointer wrap (cd_fifo d3), an ACK accepted one beyond the window (``h_acked``), a window of 33 flits (``a_window``, induction), a replay buffer write to the wrong row (``h_ram``) and a replay read of the wrong beat (``a_replay_payload``, in the proof and in Verilator).

Not covered
-----------

The cd_upk B queue and row accounting have no proof yet, and the parser proof covers only its write queue. The credit sum and cd_async_fifo at four entries are bounded as stated above, and cd_rtx is proved without bound only at the x16 rhythm. The cd_sbd proof leaves out the serializer, the receiver and the crossings to cd_trn, which only the cd_sbd unit testbench checks, the cd_reg proof covers only the answers to the partner and leaves out the counter crossing, and the Q-Channel proof covers ``cd_pwr_qch`` alone, without the link-domain half of cd_pwr that reports quiet and asleep. The cd_trn proof leaves the notice free, so it does not show that a notice belongs to the current attempt. That rests on cd_sbd, which voids its outstanding TRAIN_REQ at a loss (``a_taken_fresh`` of the cd_sbd proof), because a restart from a loss keeps the epoch.
