cd_upk: flit unpacker
=====================

cd_upk takes the payload of every data flit that cd_rtx accepts, finds the messages in it and hands each consumer whole messages on the message beat interface. The slots of each class are packed densely into 64-byte rows of the receive SRAM (192 rows of 512 bits), so a class that sends one-slot messages still uses a whole row only every fourth slot, and the SRAM sees at most about one row write per cycle. B responses and link management messages never enter the rows.

Structure
---------

==============  ====================================================================================
Module          Job
==============  ====================================================================================
cd_upk_prs      registers each beat with its slot decode, walks the slots, packs them into per-class
                staging rows, write queue
cd_upk_hdr      decodes a header slot into its kind, side slots, data beats and length
cd_upk_buf      receive SRAM, per-class row lists, free list, read arbitration
cd_upk_rdr      one per class: ring of eight slots and message beat sequencing
cd_upk_bq       64-response B queue in one RAM
==============  ====================================================================================

Parsing and staging
-------------------

A payload arrives as four beats on consecutive cycles. The parser is two stages deep:

=====  ==========================================================================================
Stage  Work
=====  ==========================================================================================
1      the beat from cd_rtx is registered, together with the kind, known flag and length of each
       of its four slots decoded as if the slot were a header
2      the slot walk, placement into the staging rows, the write queue push, the credit-release
       sum and the B slot flags, all from registered inputs
=====  ==========================================================================================

The walk starts from the count of slots still owed to the current message, which carries over from beat to beat and from flit to flit. A slot at a message boundary is a header. Its opcode gives the message length (see Messages in the interface specification), and an opcode of zero ends the flit. The fourth slot of beat 3 is never part of a message. With FEC on (``trn_fec_on`` high) the packer also leaves the third slot of beat 3 (slot 14) empty, so the walk takes two slots of beat 3 instead of three, and a message that continues into the next flit continues at its slot 0. Because the lengths are decoded in stage 1, stage 2 finds the headers without counting down slot by slot: slot ``i`` is a header when the carried count equals ``i``, or when an earlier header ``j`` of the beat has length ``i - j``. For example, with one slot owed and an AW of length 6 in slot 1, slot 0 continues the old message, slot 1 is a header and slots 2 and 3 belong to the AW, which then still owes 3 slots.

Each class has one staging row of four slots and a fill count. The ``k``-th slot a beat brings for a class goes to lane ``(fill + k) mod 4``, so each staging lane picks one of the four slots of the beat. Lanes at or past the fill count complete the row, and lanes the slot wraps into start the next one. When the row fills, it goes to the write queue with the staged lanes below the fill count and the new lanes above it, so a class completes at most one row per beat. For example, with three RD slots staged, a beat of four ARs completes one row and leaves three ARs staged. Lanes not written keep stale slots, which no reader takes.

The write queue holds up to four full rows and takes up to four in one cycle (one per class, in class order). It drains one row a cycle into the SRAM. Four entries are enough because every class holds at most three staged slots, so over any run of ``n`` beats at most ``n + 3`` rows complete while ``n - 1`` are written. A checker assertion covers the bound.

Rows, lists and credits
-----------------------

A row is allocated when it leaves the write queue. Rows never used since the last link initialisation are handed out from a counter, and freed rows from a free list. The free list and the per-class row lists share one 192-entry link table, kept in flops and read combinationally, because a class read in back-to-back cycles needs the next row of its list in the same cycle. Appending links the new row behind the class tail, and nothing walks a list.

The parser counts the rows started per class (modulo 256) and compares that count with ``crd_upk_limit`` whenever a slot starts a new row. A start when the count already equals the limit is an arrival beyond the grant.

One row is read per cycle for the five readers, in round robin among the classes whose list is not empty and whose reader has room for four more slots. The room check sees only registered state and the consumer's ready: the reader's occupancy, plus the slots of a row landing this cycle for that class, minus the beat the reader hands out this cycle. A class with rows in the SRAM gets slots from nothing but a landing read, so no staging take enters the check, and the arbitration never waits on the staging logic. A row is freed, and ``upk_crd_row_free`` pulses for its class one cycle later, in the cycle it is read. Its slots then live in the reader until the consumer takes them.

The head row of a class does not always come from the SRAM. When the class has no row in the SRAM and none in the write queue, its reader takes new slots straight from the staging row. When the head of the write queue is the class's oldest row, the reader takes its slots in the cycle the row is written to the SRAM. A row of the class further back in the write queue waits until it reaches the head. A count of slots taken from the head row makes sure that the later SRAM read of the same row skips them. A staging row whose slots have all been delivered stays allocated until more slots of its class fill it, because the sender counts exactly those slots against its grant.

Readers
-------

Each reader keeps up to eight slots in a ring. A row comes in with its first lane and slot count, and its lanes are rotated by the first lane minus the write pointer, so that lane ``l`` of the rotated row belongs in ring entries ``l`` and ``l + 4``. Each output beat takes what it needs from the front of the ring, new slots included: the header alone (``cnt`` 1, ``first``), then side slots up to four a beat, then data beats of exactly four slots, with ``last`` on the final beat. This realigns slots from row positions to message positions. The output is a register loaded when it is empty or taken, so a ready consumer gets one beat per cycle once the rows are buffered, a 65-slot ST message included. The RD reader only ever sends one-slot AR messages, so it keeps output lane 0 alone and drives the other lanes to zero. The RSP reader sends the R header on ``upk_axs_rsp_hdr`` beside the first data beat instead of on a beat of its own. It waits until five slots are in reach and then hands out the header and four data slots in one beat (``cnt`` 4, ``first``), so an R message of four beats takes four cycles. The RAW reader works the same way, so a raw flit leaves in four beats of four slots. Its header carries nothing cd_stm needs beyond the opcode, so it is not passed on, and cd_stm takes the first beat as data.

=======================  ===========================================================
Path                     Latency on an idle link
=======================  ===========================================================
AR to ``upk_axm_rd_*``   valid three cycles after the beat that carries the AR
B to ``upk_axs_b_*``     valid four cycles after the beat
credit-release LM        ``upk_crd_lm_valid`` two cycles after the beat
width LM                 ``upk_trn_wlm_valid`` two cycles after the beat
=======================  ===========================================================

B queue
-------

The B slots of a beat are flagged in parser stage 2 and registered, and in the next cycle the accepted ones are packed to the front of one entry of a 64-entry RAM, with their count. Every entry holds at least one response, so 64 entries always suffice. The head entry sits in the RAM's read register and is handed out one response per handshake, slot by slot, and the next entry is read in the cycle the last response of the head is taken. The RAM keeps read data for one cycle only, so a head that is still in use is read again in every cycle. Its word cannot be overwritten meanwhile, because it holds at least one of the counted responses. A count of responses held, not slots or entries, is checked against 64.

Rules decided here
------------------

=============================================  ==========================================================================
Case                                           Behaviour
=============================================  ==========================================================================
Several credit-release LMs in one beat         summed per class into one ``upk_crd_lm`` pulse (opcode LM, subtype 1,
                                               sums in bytes 2 to 6, all other bits zero)
Width change LM                                passed to cd_trn with its width and epoch (see Width LM), never placed in
                                               a row
Arrival beyond a class grant                   every slot of that class in the beat is dropped, and the class drops all
                                               later arrivals until ``trn_link_init`` (fatal, see below)
B slot whose responses exceed 64 held          the slot and any later B slot of the beat are dropped (fatal); a response
                                               taken in the same cycle is not counted as gone
Unknown opcode, or R with more than 16 beats   ``upk_reg_proto_err`` pulses and the rest of the flit is discarded
No free row when a full row is written         cannot happen while the grants stay within 192 rows; if it does, the row
                                               is dropped (fatal)
``upk_pwr_idle``                               high when no slot is staged, queued, buffered in the SRAM or in a reader
                                               and not yet delivered, no message is half received and the B queue is
                                               empty; a staging row whose slots were all delivered counts as empty
``upk_reg_rx_msg``                             pulses one cycle after the last beat of a message is taken
``trn_link_up``                                not used; flits accepted by cd_rtx are delivered whatever the link state
``trn_fec_on``                                 slot 14 is skipped like slot 15; the input changes only while no lane
                                               direction is in data mode, so it is used without a register
=============================================  ==========================================================================

The first fatal error pulses ``upk_reg_proto_err`` and ``upk_trn_fatal_err`` once, and cd_trn then takes the link down as a DISABLE would, sending LINK_DOWN to the partner. After that we report nothing more, not even an unknown opcode, until ``trn_link_init``. Beats already accepted by cd_rtx keep arriving for a few cycles after the error and are dropped like the first, so logging each of them would keep CD_ERR_STS.PROTO from ever being cleared. An unknown opcode on its own is not fatal and pulses ``upk_reg_proto_err`` once per flit that carries it.

``trn_link_init`` clears the parser, staging rows, write queue, lists, free list, readers and B queue in one cycle. Beats that arrive in that cycle are ignored, and so are the beats still in the parser stages, because their slots would have been cleared with the rows.

Width LM
--------

A width LM (subtype 2) is passed to cd_trn on ``upk_trn_wlm_valid`` with its width (bits 17:16) and epoch (bits 31:24) on ``upk_trn_wlm_width`` and ``upk_trn_wlm_epoch``, two cycles after the beat that carries it. It never enters the rows and uses no credit. The sender puts at most one width LM in a flit, and if a beat held two the later one would win. cd_trn checks the epoch, so cd_upk passes every width LM on. The unit testbench sends width LMs among its LMs and requires that they change no credit-release sum, but it leaves ``upk_trn_wlm_*`` unconnected, so the width and epoch passed on are not checked at unit level.

Verification
------------

The unit testbench (``dv/unit/cd_upk``) drives flits built by its own packer model with every opcode, messages that continue into the next flit, flits ended early by a zero opcode and back-to-back flits. With ``+FEC`` it drives ``trn_fec_on`` high and its packer leaves slot 14 empty. Consumers apply random backpressure, and grants follow the rows freed. Every message is checked beat by beat against the model in class order, B responses and summed credit LMs in order, and row frees against the full rows that arrived. The test also resets the link domain and pulses ``trn_link_init`` under traffic, measures the AR latency four times (so one AR completes a staging row) against the three cycles above and the ST 65-slot burst, and checks that three RAW messages beyond the grant, and 68 B responses against a queue of 64, each raise ``upk_reg_proto_err`` and ``upk_trn_fatal_err`` exactly once. The bound checker ``cd_upk_chk`` asserts the handshake rules, the write queue and B queue bounds, row allocation, and that the slots handed to a reader fit in its ring and come from one source.
