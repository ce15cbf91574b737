cd_upk: flit unpacker
=====================

cd_upk takes the payload of every data flit that cd_rtx accepts, finds the messages in it and hands each consumer whole messages on the message beat interface. The slots of each class are packed densely into 64-byte rows of the receive SRAM (192 rows of 512 bits), so a class that sends one-slot messages still uses a whole row only every fourth slot, and the SRAM sees at most about one row write per cycle. B responses and link management messages never enter the rows.

Structure
---------

==============  ====================================================================================
Module          Job
==============  ====================================================================================
cd_upk_prs      walks the slots of each beat, packs them into per-class staging rows, write queue
cd_upk_hdr      decodes a header slot into its kind, side slots, data beats and length
cd_upk_buf      receive SRAM, per-class row lists, free list, read arbitration
cd_upk_rdr      one per class: slot buffer and message beat sequencing
cd_upk_bq       64-response B queue
==============  ====================================================================================

Parsing and staging
-------------------

A payload arrives as four beats on consecutive cycles. In the cycle a beat arrives, the parser walks its four slots in order with the count of slots still owed to the current message, which carries over from beat to beat and from flit to flit. A slot at a message boundary is a header. Its opcode gives the message length (see Messages in the interface specification), and an opcode of zero ends the flit. The fourth slot of beat 3 is never part of a message.

Each class has one staging row of four slots and a fill count. The slots a beat brings for a class are placed after the staged ones. When the row fills, it goes to the write queue and any remaining slots start the next staging row, so a class completes at most one row per beat. For example, with three RD slots staged, a beat of four ARs completes one row and leaves three ARs staged.

The write queue holds up to four full rows and takes up to four in one cycle (one per class, in class order). It drains one row a cycle into the SRAM. Four entries are enough because every class holds at most three staged slots, so over any run of ``n`` beats at most ``n + 3`` rows complete while ``n - 1`` are written. A checker assertion covers the bound.

Rows, lists and credits
-----------------------

A row is allocated when it leaves the write queue. Rows never used since the last link initialisation are handed out from a counter, and freed rows from a free list. The free list and the per-class row lists share one 192-entry link table, kept in flops and read combinationally, because a class read in back-to-back cycles needs the next row of its list in the same cycle. Appending links the new row behind the class tail, and nothing walks a list.

The parser counts the rows started per class (modulo 256) and compares that count with ``crd_upk_limit`` whenever a slot starts a new row. A start when the count already equals the limit is an arrival beyond the grant.

One row is read per cycle for the five readers, in round robin among the classes whose list is not empty and whose reader has room for four more slots. A row is freed, and ``upk_crd_row_free`` pulses for its class one cycle later, in the cycle it is read. Its slots then live in the reader until the consumer takes them.

The head row of a class does not always come from the SRAM. When the class has no row in the SRAM and none in the write queue, its reader takes new slots straight from the staging row, and when its oldest row is still in the write queue, it takes them from there. A count of slots taken from the head row makes sure that the later SRAM read of the same row skips them. A staging row whose slots have all been delivered stays allocated until more slots of its class fill it, because the sender counts exactly those slots against its grant.

Readers
-------

Each reader keeps up to eight slots. Incoming slots join behind them, and each output beat takes what it needs from the front: the header alone (``cnt`` 1, ``first``), then side slots up to four a beat, then data beats of exactly four slots, with ``last`` on the final beat. This realigns slots from row positions to message positions. The output is a register loaded when it is empty or taken, so a ready consumer gets one beat per cycle once the rows are buffered, a 65-slot ST message included.

=======================  ===========================================================
Path                     Latency on an idle link
=======================  ===========================================================
AR to ``upk_axm_rd_*``   valid two cycles after the beat that carries the AR
B to ``upk_axs_b_*``     valid two cycles after the beat
credit-release LM        ``upk_crd_lm_valid`` one cycle after the beat
=======================  ===========================================================

B queue
-------

B slots are kept whole in four banks of sixteen, so that all B slots of one beat are written in the same cycle (the ``k``-th goes to bank ``(write pointer + k) mod 4``). The head slot sits in its bank's read register and is handed out one response per handshake, and the next slot is read in the cycle the last response of the head is taken. A count of responses held, not slots, is checked against 64.

Rules decided here
------------------

=============================================  ==========================================================================
Case                                           Behaviour
=============================================  ==========================================================================
Several credit-release LMs in one beat         summed per class into one ``upk_crd_lm`` pulse (opcode LM, subtype 1,
                                               sums in bytes 2 to 6, all other bits zero)
Width change LM                                parsed and ignored; acting on it belongs to later work
Arrival beyond a class grant                   every slot of that class in the beat is dropped, the class drops all later
                                               arrivals until ``trn_link_init``, ``upk_reg_proto_err`` pulses per
                                               dropped beat
B slot whose responses exceed 64 held          the slot and any later B slot of the beat are dropped,
                                               ``upk_reg_proto_err`` pulses; a response taken in the same cycle is
                                               not counted as gone
Unknown opcode, or R with more than 16 beats   ``upk_reg_proto_err`` pulses and the rest of the flit is discarded
No free row when a full row is written         cannot happen while the grants stay within 192 rows; if it does, the row
                                               is dropped and ``upk_reg_proto_err`` pulses
``upk_pwr_idle``                               high when no slot is staged, queued, buffered in the SRAM or in a reader
                                               and not yet delivered, no message is half received and the B queue is
                                               empty; a staging row whose slots were all delivered counts as empty
``upk_reg_rx_msg``                             pulses one cycle after the last beat of a message is taken
``trn_link_up``                                not used; flits accepted by cd_rtx are delivered whatever the link state
=============================================  ==========================================================================

``trn_link_init`` clears the parser, staging rows, write queue, lists, free list, readers and B queue in one cycle. Beats that arrive in that cycle are ignored.

Width LM
--------

A width LM (subtype 2) is passed to cd_trn on ``upk_trn_wlm_valid`` with its width (bits 17:16) and epoch (bits 31:24) on ``upk_trn_wlm_width`` and ``upk_trn_wlm_epoch``, one cycle after the beat that carries it. It never enters the rows and uses no credit. The sender puts at most one width LM in a flit, and if a beat held two the later one would win. cd_trn checks the epoch, so cd_upk passes every width LM on. The unit testbench does not send width LMs yet.

Verification
------------

The unit testbench (``dv/unit/cd_upk``) drives flits built by its own packer model with every opcode, messages that continue into the next flit, flits ended early by a zero opcode and back-to-back flits. Consumers apply random backpressure, and grants follow the rows freed. Every message is checked beat by beat against the model in class order, B responses and summed credit LMs in order, and row frees against the full rows that arrived. The test also resets the link domain and pulses ``trn_link_init`` under traffic, measures the AR latency four times (so one AR completes a staging row) and the ST 65-slot burst, and checks that an arrival beyond the grant and a B beyond 64 raise ``upk_reg_proto_err``. The bound checker ``cd_upk_chk`` asserts the handshake rules, the write queue and B queue bounds and row allocation.
