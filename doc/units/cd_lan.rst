cd_lan lane unit
================

cd_lan sits between cd_rtx and the PHY. Its transmit half stripes wire beats over the mapped lanes, scrambles them and sends the training words that cd_trn asks for. Its receive half finds each far lane, tests it, maps receive lanes to logical lanes, removes the skew between them, descrambles and rebuilds the beats for cd_rtx. The transmit half runs on ``tclk`` (``lclk_tx``, gated in STANDBY) and the receive half on ``lclk``.

The unit is split into ``cd_lan_tx`` (gearbox, scramblers, training words), ``cd_lan_rx_map`` (input registers, the lane-test window and the receive map), ``cd_lan_rx_lane`` (alignment and lane test of one physical receive lane, 18 instances inside ``cd_lan_rx_map``), ``cd_lan_rx`` (deskew, descrambler, receive gearbox, lane errors) and ``cd_lan_ks`` (the 32-bit keystream step of the LFSR, pure logic), with ``cd_lan`` joining them. The receive half is cut at the R2 registers of the mapped words, so that each part can be laid out on its own.

Lane modes
----------

cd_trn drives one mode for each half. The codes are ``CD_LMODE_*`` in ``cd_flit_defs.vh``.

=====  ======  ==========================================================  ====================================================
Code   Mode    Transmit                                                    Receive
=====  ======  ==========================================================  ====================================================
0      QUIET   zero words on every lane                                    clears alignment, lane test and deskew
1      ALIGN   ALIGN word on all 18 lanes                                  locks each lane on a far lane number
2      LTEST   LTEST blocks on all 18 lanes                                checks the blocks on every aligned lane
3      MARKER  MARKER words on the mapped lanes, zero on the others        deskews, then waits for SYNC
4      DATA    SYNC once on every mapped lane, then scrambled beats        waits for SYNC, then delivers beats
=====  ======  ==========================================================  ====================================================

Transmit path
-------------

The gearbox takes a beat from cd_rtx when its phase is zero (``lan_rtx_ready``), which happens every cycle at x16, every second cycle at x8 and every fourth at x4. A ready cycle with ``rtx_lan_valid`` low takes an idle beat of zeros. The beat is held in ``tx_beat_s1`` for ``R = 16/W`` cycles, and in phase ``k`` logical lane ``l`` sends beat word ``lR+k``. The output word is registered, so a beat taken at an edge starts on the wire one cycle later.

Scrambling is done per physical lane. Each of the 18 transmit lanes keeps its own 23-bit LFSR, seeded with ``seed(n)`` of the logical lane ``n`` mapped onto it at SYNC. This gives exactly the keystream of the logical lane in the interface specification, and the same LFSR produces the lane test pattern, seeded with ``seed(p)`` of the physical lane after each LTEST header. The LFSR only advances on words it scrambles.

On entry to DATA mode, and on every rise of ``pwr_rtx_tx_on``, the transmitter sends SYNC on the mapped lanes and takes the first beat in the same cycle, so the word after SYNC is word ``lR`` of that beat. While ``pwr_rtx_tx_on`` is low in DATA mode the lanes carry zero words, ``lan_rtx_ready`` stays low and the LFSRs hold. A flag on ``lclk`` remembers that the lanes were off, because ``tclk`` may stop in the same cycle in which ``pwr_rtx_tx_on`` falls, and it forces the SYNC when the clock returns. Note that a beat taken but not fully sent when ``pwr_rtx_tx_on`` falls is lost at x8 and x4, so the power controller must only drop it after idle beats.

Lanes beyond the run width, and the two repair lanes when they are not mapped, send zero words.

Width change
~~~~~~~~~~~~

Two widths matter on the transmit side. The beat width is the number of logical lanes that carry beat words, and in DATA mode it is the width tag that cd_rtx sends with every beat (``rtx_lan_width``). The gearbox takes each beat at the width of its own tag. cd_rtx changes the tag only after 16 idle beats. The run width (``trn_lan_tx_run_width``) is the number of logical lanes that cd_trn keeps powered. A lane below the run width but above the beat width sends scrambled idle words when it has just been woken for a widening, and zero words when a narrowing has left it behind. Outside DATA mode both widths are ``trn_lan_tx_width``, and through STANDBY the beat width is held so that the wake SYNC goes on the lanes of the first beat after the wake.

When the tag of the next beat differs from the beat width, the gearbox holds ``lan_rtx_ready`` low for one cycle and sends SYNC in the cycle after it on every lane of the new width, taking the beat in the SYNC cycle as it does on a wake. All scramblers of the new width restart from ``seed(n)`` there, and the lanes that left the width send zero words from then on. A lane that starts running in DATA mode sends SYNC once on its own and then scrambled idle words until the switch. We keep its scrambler running, rather than sending zero words, so that a receiver which has already taken the LM assembles clean idle beats from it until the SYNC.

For example, a widening from x4 to x16 raises the run width to x16 once the lanes are up, so logical lanes 4 to 15 send SYNC in the next cycle and then scrambled idle words. The width LM and its 16 idle beats go out on lanes 0 to 3, the gearbox then loses one cycle, all 16 lanes send SYNC, and the first beat tagged x16 follows. A narrowing from x16 to x4 sends SYNC on lanes 0 to 3 at the switch, while lanes 4 to 15 send zero words until the LM is acknowledged, the wire has switched and cd_trn lowers the run width, and the PHY then takes them to P1. A replay that goes back to the old width switches the same way, with SYNC on all lanes of the old width.

The receiver keeps its own copy of ``trn_lan_rx_width``, which cd_trn changes on the accepted LM flit, about four cycles after its last beat leaves cd_lan. That is well inside the 16 idle beats in front of the switch, so the SYNC at the switch normally arrives at the new width and reseeds every active lane with the phase at zero. The gearbox phase is the count of words since the last SYNC seen on every active lane, kept modulo four (x16 ignores it and x8 uses bit 0). A new receive width leaves the count alone, so between the LM and the switch SYNC the receiver builds idle beats at a phase that means nothing, and the switch SYNC restarts the count. No data word moves the phase, so a bit error in an idle word cannot leave the gearbox out of step. A receiver that takes the LM only after the SYNC of a widening still has the right phase, because that SYNC also reached every lane of the old width. A receive lane above the width waits for a SYNC after it showed electrical idle or a plain zero word, and on that SYNC its descrambler is reseeded on its own. The deskew taps of all 16 logical lanes stay valid from training, so a widening needs no new MARKER phase.

A receiver that did not accept the LM sees SYNC on only some of its lanes and zero words on the rest at a narrowing, so it does not reseed and keeps discarding until the replay from the LM switches back with SYNC on all of its lanes. A receiver that did accept the LM but then gets a replay of it at the old width (its ACK was lost) sees SYNC on all of its active lanes, reseeds, and takes the wider flits as garbage. It reports one CRC error and a NAK that covers the LM, and it is back in step at the next switch.

Training words
~~~~~~~~~~~~~~

ALIGN, LTEST header, MARKER and SYNC follow the lane words table of the interface specification. MARKER words start one cycle after the mode changes to MARKER, because the lane assignment is registered from the map and would otherwise still hold the previous map for that cycle. An LTEST block is the header followed by 127 pattern words (``CD_LTEST_BLOCK`` words in all), and blocks repeat for as long as the mode is LTEST, each one reseeding the pattern. The MARKER count steps once per word and is the same on every lane in a cycle.

Receive path
------------

=====  ===========================================================================
Stage  Work
=====  ===========================================================================
R1     PHY words and ``phy_rx_eidle`` registered, alignment and lane test per lane
R2     logical lane words picked through ``trn_lan_rx_map``, MARKER decode
R3     delay line tap per logical lane (0 to 4 words)
R4     SYNC detect, descramble, receive gearbox into ``lan_rtx_data``
=====  ===========================================================================

``lan_rtx_valid`` rises in the cycle after the last word of a beat has passed R3, so a beat leaves cd_lan four ``lclk`` cycles after its last word reaches the PHY port at x16, plus the deskew delay of the lane.

Alignment and lane test
~~~~~~~~~~~~~~~~~~~~~~~

In ALIGN mode a receive lane locks after eight equal ALIGN words in a row and then reports the far physical lane number on ``lan_trn_align_id``. The lock holds until the mode returns to QUIET.

In LTEST mode an aligned lane waits for the LTEST header that carries its locked far lane number, then checks every word against the pattern seeded with that number, and every 128th word against the header again. Any mismatch after the first header fails the lane. A lane passes (``lan_trn_ltest_ok``) once a whole block has matched and no mismatch has been seen. Words before the first header, such as the partner's last ALIGN words, are not checked.

With ``trn_fec_on`` high a bad word in a run of ALIGN words is skipped rather than restarting the run. The lane keeps a one-bit note that it has just skipped, holds its count and last lane number, and restarts only on a second bad word in a row. In the lane test a 4-bit counter per lane counts the bad words of the current block (the header included) and clears at each header. A mismatch fails the lane only when the counter already holds ``cfg_lt_thresh``. Words before the first header are not counted, and a corrupted first header simply makes the lane wait 128 words for the next one, which still leaves it a whole block inside the window.

``lan_trn_ltest_done`` rises 264 words after the first header seen on any lane, which gives every lane within four words of skew one full block and most of a second. The results are frozen from then on, so a partner that moves on to MARKER words does not fail its lanes.

Deskew
~~~~~~

In MARKER mode the receiver waits for a cycle in which every active logical lane shows a MARKER carrying its own logical number at R2, and takes the counts. Each lane's count minus that of logical lane 0 must lie within four words either way, and the lane with the smallest count, which arrives last, gets no delay. Every other lane is delayed by its count difference. After eight settling cycles the receiver checks that all active lanes show the same count at R3 for eight cycles and then raises ``lan_trn_deskew_ok``. A failed check starts over. With FEC on the check tolerates one failing cycle and starts over on the second. A count field hit by a bit error in the cycle the counts are taken gives a skew out of range, a delay beyond four words or wrong delays that fail the check, and deskew starts over in each case. A delay beyond four words is never loaded into the taps. In ``cd_lan.marker_count`` deskew took 25 to 37 cycles at the receiver with the error, against 21 at the clean one. For example, with logical lanes 0 to 3 showing counts 17, 19, 16 and 20, the delays are 1, 3, 0 and 4 words.

The delay taps are kept until the mode returns to QUIET, ALIGN or LTEST.

SYNC and descrambling
~~~~~~~~~~~~~~~~~~~~~

Once deskewed, in MARKER or DATA mode, the receiver reseeds all descramblers with ``seed(l)`` when every active lane shows SYNC at R3 in the same cycle, and raises ``lan_trn_sync_ok``. From the next word on every word is descrambled and written into its place in the beat, and ``lan_rtx_valid`` pulses for each complete beat in DATA mode only. Idle beats are delivered as zero beats.

The receiver leaves sync, and waits for the next SYNC, when ``phy_rx_eidle`` is high on an active lane or when every active lane carries a plain zero or ALIGN word. Scrambled data never looks like that, so a partner that has dropped into electrical idle or started a retrain is not descrambled into garbage beats. A SYNC seen while in sync reseeds again, which is how a wake from STANDBY is picked up.

With FEC on, SYNC and zero words are taken within Hamming distance 1. Each of the 16 logical lanes has two detectors, one on the word and one on the word XOR SYNC, that tell whether at most one bit is set. They are trees of bit pairs five levels deep, each node keeping an "any bit" and a "more than one bit" flag. The exact compares of FEC off are the "any bit" flags of the same trees, and the trees sit in R4, so the FEC mode adds no cycle. The ALIGN part of the plain-word test stays exact. The zero test that puts a lane above the width into waiting for its SYNC also stays exact, because a lane that misses one zero word is caught by the next.

``lan_rtx_data_mode`` is high while ``lan_trn_sync_ok`` is, that is from the SYNC until the receiver leaves sync or the mode leaves MARKER and DATA. ``lan_rtx_valid`` rises only while it is high, and it falls in the cycle in which the first beat is not delivered. cd_fec uses it to drop a window that is still open.

Lane errors
~~~~~~~~~~~

``lan_reg_lane_err`` pulses on a physical receive lane for:

* an ALIGN word with a different far lane number after the lane has locked (ALIGN mode);
* a lane test mismatch after the first header and before ``lan_trn_ltest_done`` (LTEST mode);
* a lane that has not passed when ``lan_trn_ltest_done`` rises, once per lane test, so that a dead lane which never locks is counted too;
* a word that is neither a MARKER for its logical lane nor SYNC, after deskew and before SYNC (MARKER mode).

With FEC on, a wrong ALIGN word and a word other than MARKER count only when the word before them on that lane was bad too, and a lane test mismatch counts only when the bad-word counter of its block already holds ``cfg_lt_thresh``. The count at the end of the lane test is the same in both modes. A flip in the count field of a MARKER word after deskew is not a lane error in either mode, because only the tag and the logical lane number are compared there.

Rules decided here
------------------

These points are not fixed by the interface specification and should move there.

* An LTEST block is the header and 127 pattern words, repeated. A receive lane passes after one whole block with no mismatch.
* A receive lane locks after eight equal ALIGN words.
* With FEC on, SYNC and zero words are taken within Hamming distance 1, and the deskew check rides over one failing cycle.
* The receiver drops sync on electrical idle or on an all-zero or all-ALIGN word on every active lane, and resyncs on any later SYNC.
* ``pwr_rtx_tx_on`` only matters in DATA mode. Training words go out whatever its value. It must be high whenever the link is not in STANDBY, including the DATA-mode steps before ACTIVE, or SYNC is never sent.

Verification
------------

The unit testbench (``dv/unit/cd_lan``) trains two dies against each other, each with its own cd_lan and cd_trn, through a lane model per direction and a sideband model that delivers a message about 2,000 cycles after taking it. Every run draws lane reversal per direction and a skew of 0 to 4 words per lane, with both 0 and 4 present. Die A writes TRAIN, and both links must come up within 20,000 cycles with one link initialisation each. We then compare the lane maps, widths, good lanes and reversal flag of each die with a plan worked out from the lane model, check that each transmitter runs exactly its trained width, and send random beats both ways. Every non-zero beat must arrive in order and unchanged. A transmit monitor rebuilds every lane word from the beats taken, with its own scrambler and the planned map, and checks the training words, and a deskew monitor checks ``lan_trn_deskew_ok`` against the MARKER words at the receiver's PHY port. A reference model of the lock rule follows every receive lane of both dies from the words at the PHY port and must agree with ``lan_trn_align_ok`` in every cycle. Between each lane model and its receiver sits a bit-error injector, which can flip chosen words (the n-th ALIGN, MARKER, SYNC or zero word of a lane, or given positions of the next lane-test block) and add random errors at a rate per lane.

``+FEC`` sets FEC_EN on both dies, and every case runs in both modes. The cases with bit errors expect the rules of each mode, so the FEC-off rows show that those rules are unchanged.

=================  =========================================================================================
Case               What it adds
=================  =========================================================================================
``x16``            no dead lane, so both directions run x16
``dead``           one random dead lane in each direction with spares on, so both directions stay x16
``nospare``        spares off on die B and one of lanes 0 to 15 dead from A to B, so A to B runs x8
``x8``             die B's width limit of x8, which holds both directions, and a dead lane from B to A
``x4``             die A's width limit of x4, and a dead lane from A to B
``retrain``        RETRAIN on die A under traffic, after which the link must drop and train again without
                   a link initialisation
``reset``          a reset of die B's link domain with LINK_DOWN on the sideband, after which A must go down,
                   and TRAIN from B must bring the link up with a second link initialisation on each die
``standby``        A's transmitter stops four times for 50 to 300 cycles with its clock gated, and traffic
                   must resume after the wake SYNC
``standby_eidle``  the same, but A's lanes show electrical idle and noise while stopped, so B's receiver
                   must leave sync on ``phy_rx_eidle`` rather than descramble the noise
``width``          A to B steps through x8, x4, x16, x4, x8, x16 and x8 the way cd_rtx and cd_trn change
                   width, and B must receive at each new width once its LM has been taken
``bad_align``      at B, a bad word in a lane's run of ALIGN words, two in a row on another lane, and after
                   lock one and two wrong ALIGN words on two more lanes. The lock reference checks the lock
                   cycle, and the lane errors must be 1 and 2 with FEC off and 0 and 1 with FEC on
``bad_ltest``      a threshold from 1 to 4 on both dies, that many bad words in one block of a lane to B
                   and one more in a lane to A. With FEC on only the lane to A is dropped, with FEC off both
                   are. The lane errors must be the mismatches plus one, or with FEC on 0 and 2
``bad_marker``     at B, a bad MARKER word during the deskew check, which must restart the deskew once with
                   FEC off and not at all with FEC on, then one and two bad MARKER words on two lanes after
                   deskew, with lane errors 1 and 2, or 0 and 1 with FEC on
``bad_sync``       one bit wrong in the first SYNC word of one lane to B. With FEC on the link comes up
                   from the first training, with FEC off B waits for its step timeout and the link comes up
                   from a second training with a second link initialisation
``bad_zero``       four STANDBY entries of A as in ``standby``, the second and fourth with a bit error on one
                   lane in the first zero word. With FEC on data mode at B must end the same number of cycles
                   after the zero words as on a clean entry and no stray beat arrives, with FEC off one cycle
                   later after one stray beat
``noisy``          FEC on only: a bit error rate of 3e-5 on every lane of both directions up to the first
                   SYNC word of the lane, a dead lane each way and a lane to B at 1e-2. Both directions must
                   train once, to x16, with the dead and the broken lane dropped
``width_flip``     A to B steps through x8, x4, x8, x16, x4 and x16 as in ``width``, with a dead lane, and
                   at B one bit of the low byte of an idle word on logical lane 0 is flipped after B has taken
                   each new width. From x4 to x8 B takes the LM only after the switch SYNC and the flip hits
                   word 1 of a beat. Every data beat must arrive unchanged, each stray beat must hold exactly
                   one set bit, and the link must train once
``marker_count``   a bit error in the count field of the MARKER word from which B takes its counts (count
                   bit 0, 7 or 1 by seed modulo 3). B must take its counts exactly twice and A once, with
                   one training and no lane error
``sleep_dead``     both dies sleep with their lanes off and the PLLs unlocked, and a mapped lane from A to B
                   dies in SLEEP (even seeds) or as B starts MARKER on the wake (odd seeds). The wake must
                   fall back to a lane test, map the lane out and reach ACTIVE within 20,000 cycles without
                   a link initialisation
=================  =========================================================================================
