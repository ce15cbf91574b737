cd_pck flit packer
==================

cd_pck takes whole messages from cd_axs (RD, WR), cd_axm (RSP, B), cd_stm (ST, RAW) and cd_crd (credit-release LM) and packs their slots densely into the fifteen slot positions of a data flit payload, or the first fourteen with FEC on. It hands each payload to cd_rtx as four beats. The packer never waits to fill a flit while nothing more is ready, and it sends nothing when idle.

Pipeline
--------

The packer has an input stage, a slot buffer and an output register.

In the input stage we take one source beat per cycle, plus the first beat of the next message at a message boundary. Between messages we run the weighted round robin over the classes whose source offers a first beat and whose whole message (``len``) fits in its credits, take the winner's first beat (up to four slots, header in slot 0), and register the charge of its ``len``, which cd_crd sees on ``pck_crd_use_*`` in the next cycle. The register keeps the round robin off the output ports. A waiting LM and a waiting B slot are placed in front of that beat in the same cycle, so they cost no input cycle and go ahead of every class. The remaining beats of the message then come from the same source, one per cycle.

When the last beat of a WR, RSP, ST or RAW message is taken and the source offers the first beat of its next message beside it (the ``next`` signals), we take both in one cycle and charge the new message then. We do this only where the round robin would pick the same class at the boundary anyway, that is when the class has weight left or no other source offers a header, and only when its room flag is set, no LM, B slot or width LM waits and the buffer has room for eight slots. The round robin counts the joined message as a win of its owner. Once the owner's weight is spent, a header of another class counts even when that class is not eligible yet. A header offered for the first time has no length fit in its first cycle, and if the join went ahead the round robin would reload the owner's weight, so the other class would wait a whole weight of messages. Otherwise the last beat goes alone and the next message starts in the following cycle as before. A stream of 17-slot R messages (beats of 4, 4, 4, 4 and 1) then enters at 17 slots in four cycles, faster than the 3.75 slots a cycle the link takes.

The slot buffer holds 32 slots in a circular array. Up to eight slots are written per cycle at the write pointer, rotated by the pointer's low bits, and the input stage takes a beat only while at most 24 slots are buffered. For reading we treat the array as four banks of eight rows (bank = address modulo four). The four slots of a beat always sit in four different banks, so each bank does one 8-way read at the row of its slot and a 4-way rotation by the read pointer's low bits puts the slots in order. This replaces four 32-way reads. A flit starts when 15 slots are buffered (14 while ``trn_fec_on`` is high, because slot 14 then carries the parity), or earlier when the input stage is at a message boundary and has nothing to take but ARs (no eligible class other than RD, no LM, no B). ARs do not hold a flit back, because a steady stream of them would otherwise wait for a gap or a full flit, and the R data of the far side would then come back in bunches. A short flit may wait a few cycles for a stream's next message, as described below. A message that does not fit continues in the next flit.

The fit of each class is worked out a cycle ahead and registered, so the round robin starts from flops and no length compare sits between a source's ``valid`` and its ``ready``. In each cycle we compare against ``crd_pck_avail_next``, cd_crd's credit for the next cycle before the charge it sees in this cycle, less that charge (committed in the cycle before) and the charge committed in this cycle, and register two flags per class:

* room: the class could start its largest message (RD 1, WR 73, RSP 65, ST 73, RAW 17 slots). For the class charged in this cycle the charge is added to the largest message before the compare. Room covers a header that a source offers for the first time in the next cycle, whose length we cannot know yet, and it is the only flag a joining first beat is checked against.
* length fit: the source offers a header that is not taken in this cycle and its ``len`` fits. The same header is offered next cycle, and cd_crd releases no rows of a class whose source offers anything or whose charge is still on its way (``pck_crd_busy``), so the credit cannot shrink under it.

A class is eligible when either flag is set. Both are exact, never optimistic, so ``len <= crd_pck_avail`` holds for every charge. A new header of a class that has no room but fits waits one cycle for its length fit, which only happens when the class is short of credit anyway.

The output register holds one beat. Once beat 0 of a flit is presented, beats 1 to 3 follow on consecutive cycles whenever cd_rtx is ready. Each beat takes the slots that are buffered in the cycle it is loaded, up to four (two for beat 3 with FEC on, three otherwise), so a flit never waits for a slot. A flit that started short therefore still takes the slots written while its first beats go out. For example, a flit that closes with five slots of a one-read R message sends the header and three data slots in beat 0, and if the next R message has been taken in the meantime, beat 1 carries the last data slot of the first message and the first three slots of the second. Once a beat leaves with fewer slots than it can hold, the payload has ended, and the rest of the flit is zero, so the slot after the last message has opcode zero.

When the packer is idle (empty buffer, no flit in progress, output free) and the slots taken in a cycle end a message with no other class eligible and number at most four, those slots go straight into the output register as beat 0 of a flit of their own. They are also written to the buffer and read back at once, so the pointers stay as they are for a normal flit. This saves a cycle for a lone AR or B on an idle link. A burst that starts on an idle packer therefore opens with a short flit, and the slots that follow fill the next one. Beat ``b`` carries slots ``4b`` to ``4b+3`` and the fourth slot of beat 3 is always zero.

=====================  ===================================================================
Latency                Cycles
=====================  ===================================================================
Header handshake to    1, on an idle packer (bypass into the output register), otherwise 2
``pck_rtx_valid``       (buffer write, then output register)
Between flits          0 while 15 slots are buffered
=====================  ===================================================================

Waiting for a stream's next message
-----------------------------------

A source fed by a message builder drops ``valid`` for a few cycles between two messages while it builds the next one, and it keeps ``busy`` high meanwhile. If the flit closed at once in such a gap, it would leave short and the next message would open a new flit. We therefore count a class as under way when it had a beat taken, its ``busy`` has stayed high since then, it is not offering a beat yet and its room flag is set. While a class is under way, a flit that could close early waits, but for at most three cycles in a row. Then it closes anyway, so the packer still sends partial flits rather than waiting for a source that stalls. A full flit never waits, and a flit that has waited its three cycles closes at the next chance. The bypass of an idle packer is not taken while a class is under way, so those slots wait in the buffer too.

A class that is only staging its first message (``busy`` high, but no beat taken since ``busy`` rose) does not count. Otherwise a lone AR would wait behind a stream source that has started to collect a packet it may not finish for a long time, and the AR latency would grow by the wait. A class that offers a header is already eligible and holds the flit open by the rule above, so ``valid`` needs no term of its own. We use the room flag and not the length fit because the next message's length is not known yet.

``pck_rtx_pending`` covers the same classes and every source that offers a header that fits, so cd_rtx holds its control flits while the data flit that will carry the ACKs is still being built.

Rules we decided
----------------

* A weight counts messages. The class that won last keeps the grant while it offers an eligible header and has weight left, otherwise the next eligible class in the order RD, WR, RSP, ST, RAW wins and reloads its weight. A weight of zero counts as one, so that no class can be shut out. After reset the search starts at RD.
* A class is eligible only at a message boundary and only when its room or length-fit flag is set. A class keeps its room after a charge as long as its credits minus the charge still hold a largest message, so the same class can start a one-slot message every cycle.
* A joined first beat is taken only with the last beat of its own class (``next_ready`` implies ``ready``), and it is charged in that cycle.
* ``pck_rtx_valid`` never drops inside a flit. cd_rtx may rely on the four beats of a flit arriving on consecutive cycles when it holds ``rtx_pck_ready`` high.
* ``pck_crd_starved`` is asserted for a class whose source offers a header that does not fit ``crd_pck_avail`` less a charge on its way, and it is registered. It uses an exact compare of its own, so the one-cycle wait of a length fit never raises it.
* ``pck_crd_starved`` is also asserted for a class between messages whose source is busy and which has no room for a largest message. The loan that answers the flag takes a whole credit loop (about 45 cycles at x16), and we want it to arrive while the class still sends on the credit it has rather than after the class has stopped.
* ``pck_reg_tx_msg`` pulses once per class message, in the cycle after its first beat is taken.
* ``pck_rtx_pending`` is high while a message is in progress, any slot is buffered or on its way out, a source offers a header that fits or a class is under way, so cd_rtx holds back control flits for ACKs and credits that the next data flit will carry.
* ``pck_pwr_idle`` is high when no message is in progress, the buffer is empty and no flit is in progress or waiting at the output. It does not look at the sources, which report their own idle state.
* While ``trn_link_up`` is low no source, B or LM beat is accepted and no new flit starts. A flit that has started is finished if cd_rtx takes it.
* ``trn_link_init`` empties the packer: the buffer, the flit in progress, the output beat, the message in progress and the round robin state are cleared. Sources must drop a message they had started, because its remaining beats would otherwise be taken as a new header.

Width LM and backlog
--------------------

cd_trn offers a width LM slot on ``trn_pck_wlm_valid`` and ``trn_pck_wlm_data``. At the next message boundary the packer stops taking headers, credit LMs and B slots, closes the flit it has, and waits until the buffer and the output are empty. It then writes the LM alone (``pck_trn_wlm_ready``), so the LM is slot 0 of the next flit, and raises ``pck_rtx_wlm`` with beat 0 of that flit. cd_rtx needs the flag to know which sequence number ends the old width. The rule costs one short flit per width change, which is rare, and it keeps a marker bit out of the slot buffer. Like the other LMs, the width LM uses no credit. A link initialisation drops the flag together with the buffer.

``pck_pwr_backlog`` (9 bits) is the sum of ``len`` over every source that offers a header, plus the slots in the buffer, two cycles late. Each class's part and the buffer fill are registered first and summed in the next cycle, because the ten operands in one cycle behind the input ports missed 480 MHz by 22.3 ps in ``make synth UNIT=cd_pck``. It feeds the width policy, which widens at once above ``CD_WPOL_THR.BACKLOG``.

The checker asserts that the LM is taken only into an empty packer, that ``pck_rtx_wlm`` comes only with beat 0 whose slot 0 is a width LM, and that the offered slot stays stable while the link is up. The unit testbench ties the width LM input off, so these paths are not yet simulated at unit level.

Verification
------------

The unit testbench ``dv/unit/cd_pck/tb_cd_pck.sv`` runs cd_pck with cd_crd on the sending die and a second cd_crd as the far receiver's credit keeper. It has five cases, ``all``, ``join_fair``, ``wrr_order``, ``crd_first_update`` and ``crd_poll``. A far receiver model parses every flit from the header formats of the specification, checks each class's messages against the queue of messages its source was given (whole, once and in order), checks the B slots in order, checks that slot 15 is zero (and slot 14 too with ``+FEC``, where the model parses 14 slots) and that nothing follows an opcode of zero, and checks that every slot arrives within the cumulative grant that the sender had seen. It also counts the rows each class starts at the far side, as cd_upk's parser does, and reports a slot that starts a row when that count has reached the far cd_crd's ``crd_upk_limit``, which cd_upk would drop as an arrival beyond the grant. It also checks that rows owed by the far cd_crd go out in a header within ``cfg_ack_coalesce`` cycles plus the model's flit gap. Consumers free rows at random rates, and headers cross between the dies with a fixed delay of 16 cycles. The source models pack every message densely, and behind a last beat of WR, RSP, ST or RAW they offer the first beat of the next queued message 80 percent of the time. They drive ``busy`` as a builder-fed source does: high from the first staged beat until the last beat is taken and through the staging gap between two messages, and low in the idle gaps that a third of the pauses between messages are. The ``all`` case counts the first beats that joined a last beat and the cycles in which a short flit waited for a class under way, and fails if either is zero. The checker asserts that no flit waits more than three cycles, that a beat carries nothing above its slot count and that nothing follows a short beat in its flit, and it covers a beat that took slots written after its flit had started (more than 150 such beats in seed 1 of ``all``). The case runs a stream phase, random traffic with backpressure, a phase with slow consumers that forces lending and reclaim, a link initialisation in mid-traffic and a reset in mid-traffic, in both cases with sources offering beats in the first cycle afterwards.

The ``all`` case was run with seeds 1 to 12 (the binary of the command below with ``+SEED=n``), and each printed ``TEST PASSED``. Seed 1 gave these figures.

=============================================================  ==========================
Measurement                                                    Seed 1
=============================================================  ==========================
Stream of 200 ST messages of 65 slots, output idle cycles      0 in 3,054 busy cycles
Stream slot efficiency (message slots per 15 flit slots)       100.0 percent
Peak rows held by ST at the far receiver                       115 (19 dedicated)
Random traffic, 70 percent ready at cd_rtx, slot efficiency    99.8 percent
First beats joined to a last beat, whole run                   377
Cycles in which a short flit waited for a class under way      20
=============================================================  ==========================

::

  make test TEST=cd_pck.all SEED=1 COVERAGE=0

The case ``join_fair`` checks the round robin at a join. WR has a weight of two and streams messages of five or six slots, each joined to the last beat of the one before, so its weight is spent at every second boundary. ST has two dedicated rows, so it never has room for its largest message, but its own message of five slots fits. The testbench offers ST's header for the first time in a cycle in which WR's weight is spent and WR offers a last beat with a join, and then counts the messages WR starts before ST starts. By the round robin that count is zero. The case arms itself from cd_pck's round robin state and checks afterwards that the cycle was the one wanted, and it fails unless eight attempts reach it. Seeds 1 to 12 pass. With the packer as it was before the fix, WR started two messages ahead of ST in each attempt (seeds 1 and 8).

::

  make test TEST=cd_pck.join_fair SEED=1 COVERAGE=0

The case ``wrr_order`` checks the order of the weighted round robin. WR (weight 3) and ST (weight 2) keep long queues of short messages, each first beat joined to the last beat before it, with rows to spare for both, and every run of messages that one class starts in a row must be exactly its weight long. The first two runs are not judged, because a header offered for the first time has no length fit yet, and the case fails unless 40 runs are seen.

The case ``crd_first_update`` checks the first credit update after a link initialisation. Every dedicated allocation is set below a largest message (RD 0, WR 18, RSP 16, ST 18 and RAW 4 rows), so the first grant of each receiver is a small update. Between reset and the first link initialisation both cd_crd instances must stay idle and owe nothing, and after each of three link initialisations an update must become owed within 100 cycles, but not before ``cfg_ack_coalesce`` cycles (8 in the bench) have passed.

The case ``crd_poll`` checks the poll timer of a starved sender. ST has two dedicated rows and the far die sends nothing of its own, so once the first grants have crossed, neither cd_crd owes anything. The bench then offers one ST message of 65 slots, which starves, and only the near die's poll timer can carry the starved flag to the far die. A control flit must become owed within four cycles of ``cfg_crd_poll`` (64 in the bench) after the starved flag rises, and the message must arrive within 4,000 cycles on the rows the far die lends. This is done after each of three link initialisations. Seed 1 sees the flit owed 65 cycles after the flag in every round.

``make synth UNIT=cd_pck`` gives 38,703 cells and a worst setup slack of 375.5 ps at 480 MHz at the slow corner. The worst path runs from ``trn_link_up`` to ``pck_axs_rd_ready``, between the input and output port delays. The charge register keeps the round robin off ``pck_crd_use_slots``, where the path had failed by 85 ps once the round robin also selected a 512-bit first beat.
