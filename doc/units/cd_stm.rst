cd_stm: stream and raw flit adapter
===================================

cd_stm carries AXI4-Stream packets and raw flits over the link. The transmit half (``cd_stm_tx``) cuts ``s_axis`` into ST messages, the receive half (``cd_stm_rx``) rebuilds them on ``m_axis``, and ``cd_stm_raw`` moves raw flits in both directions without segmentation.

Stream transmit
---------------

Each beat taken at ``s_axis`` is first held in an input register, and the segment decision is made from the registered beat in the next cycle. TREADY is high while that register is empty or its beat is being passed on, so the port still takes one beat per cycle. The register adds one cycle from ``s_axis`` to the ST header. We need it because ``cd_top`` keeps cd_seg_stage as a separate module, and there the key compare against the open segment and the cut logic behind it missed 480 MHz when they started at the port, after its input delay. A beat already in the register is passed on while ``pwr_port_block`` is high, so the unit can still become idle.

Beats then go into the shared segment stager (``cd_seg_stage``), the same module that stages W data in cd_axs and R data in cd_axm. It writes each beat into its 64 x 512 staging RAM and adds it to the open segment, keyed on TID, TDEST and TUSER. A segment closes at TLAST, at 16 beats, when the key changes, or once the port has been quiet for the flush time (below). TKEEP of the open segment is gathered into side rows, so a segment with sparse TKEEP costs only its side beats.

The shared message builder (``cd_msg_build``) packs the ST header, the side slots when some TKEEP is not all ones, and the data densely, reading one staging row a cycle. A 16-beat segment without side slots is 65 slots in 17 interface beats (16 of four slots and one of one) but takes only 16 cycles, because its one-slot last beat goes to cd_pck together with the first beat of the next segment. A segment's first beat is offered three cycles after the builder starts it, or about four with side slots, where it waits until the beat behind it can be offered as well.

Flush time
~~~~~~~~~~

The quiet time is counted in ``cd_stm_tx`` at the port and not in the stager. A beat can wait in the input register while the staging RAM is full or the descriptor queue has no room, and such a beat has arrived although the stager has not seen it yet. The counter restarts when a beat is taken. It then counts every cycle in which no beat is offered (TVALID low) and stops, without restarting, while a beat is offered and waits for TREADY. Once it reaches ``cfg_st_flush`` (1 when the field is zero), the count is done:

* With the input register empty, the stager closes the open segment. If the descriptor queue is full, the segment stays open until the queue has room, but no beat can join it any more.
* Every beat taken while the count is done carries a gap flag into the input register. The stager treats a pushed beat with the flag like a key change, so the beat starts a new segment and the old one leaves in the same cycle.

For example, with ``cfg_st_flush`` at 32 and a beat taken in cycle 100, a beat first offered in cycle 132 (31 quiet cycles) joins its segment, and a beat first offered in cycle 133 or later starts a new one. This holds even when the second beat waits behind a full descriptor queue and reaches the stager only once the queue has room again.

A beat offered while the port is closed by ``pwr_port_block`` or a flush does not stop the counter, so an open segment still closes and the unit can become idle for the power handshake. The W staging of cd_axs and the R staging of cd_axm use the same stager without a quiet time, because their segments only end at the last beat, at 16 beats or on a key change.

Stream receive
--------------

The header gives TID, TDEST, TUSER, the beat count and the last bit, the side beats fill a 16 x 64 TKEEP buffer, and each data beat goes to a two-entry output queue with TLAST on the last beat of a segment whose last bit is set. A 256-bit vector records which TIDs have a packet open at ``m_axis``, and a 256 x 8 table behind the RAM wrapper keeps the TDEST of each.

Raw flits
---------

A raw flit goes out as a RAW message of 17 slots, the header slot and the 16 slots of its four data beats. Each beat taken at ``s_flit`` is written into the 16 x 512 transmit RAM, which is split into four quarters of one flit each. A flit claims the next quarter with its first beat, and once its fourth beat is written it is offered to the shared message builder (``cd_msg_build``, without side rows). The builder uses the transmit RAM as its data RAM. It reads the four data beats from the quarter, one a cycle, and packs header and data densely into beats of 4, 4, 4, 4 and 1 slots. The one-slot last beat goes to cd_pck together with the first beat of the next flit on ``stm_pck_raw_next_*``, so flits sent back to back take four cycles each. That is 4.25 slots a cycle, above the 3.75 of the link. A quarter is free again in the cycle the builder issues the read of its last beat, because a new beat can only be written there from the next cycle on.

``stm_pck_raw_busy`` is high from the first beat of a flit taken at ``s_flit`` until the builder has handed its last beat to cd_pck. It stays high between two messages while another flit is staged or in the builder, when ``stm_pck_raw_valid`` may be low for a few cycles.

On the receive side cd_upk keeps the RAW header, which holds nothing but the opcode, and sends the flit as four beats of four data slots, all of which are taken as data. The checker asserts that every beat has four slots and that first and last fall on beats 0 and 3. The four data beats are queued, and a flit is released on ``m_flit`` only when all four beats are there. ``m_flit_last`` marks the fourth beat.

The receive queue is a 16 x 512 RAM behind the RAM wrapper. The RAM's own read register is the head of the queue, and a word is read as soon as the head is free or being taken, so the queue passes one beat per cycle once it is running. A beat written into an empty queue reaches the head two cycles later. The RAM macros keep read data for one cycle only, so a head that waits is read again in every cycle. Its word therefore stays in the RAM until the head is taken, and the queue holds 16 beats including the head. It holds at most two whole flits, because the status queue that marks each flit good or cut has two entries.

=================  ==========  ===============================================
Queue or RAM       Size        Contents
=================  ==========  ===============================================
stream staging     64 x 512    stream beats, in arrival order
side RAM           16 x 512    TKEEP, eight segment slots of two rows
open packets       256 bits    packet open at ``m_axis`` per TID
TDEST table        256 x 8     TDEST of the open packet per TID
raw transmit RAM   16 x 512    four flits, also the builder's data RAM
raw receive queue  16 x 512    raw flit beats
=================  ==========  ===============================================

Link loss
---------

The unit enters flush when the link goes down, which is also its reset state. Staged segments and raw flits are dropped and a partly sent message is abandoned.

On the transmit side, every TID with a packet open at ``s_axis`` is marked. The rest of such a packet is taken with TREADY high and dropped up to its TLAST, even after the link is up again, and only then does that TID send new packets. Other beats wait with TREADY low while the link is down. A raw flit cut at ``s_flit`` is treated the same way: its remaining beats are taken and dropped.

On the receive side, every packet open at ``m_axis`` is closed with one beat that has TKEEP zero, TDATA zero, TUSER zero and TLAST, with the packet's TID and TDEST. ``stm_reg_cut`` pulses once for each such beat. The lowest open TID is found in two registered steps (the lowest TID in each group of 16, then the lowest group), and its TDEST is read from the table in the next cycle, so closing beats leave at most one every four cycles. The table is read again in every cycle that the closing beat waits for the output queue. A partial raw flit is padded to four beats and marked bad, and the output skips it, so a flit is never delivered in part. The pad beats are written with whatever the input holds, since they never leave.

A reset of the unit's own link domain is not a link loss for this die. The unit returns to its reset state and closes nothing at its own ``m_axis``, because the agents on its ports are reset with it. The partner sees the loss and closes the packets that are open at its ``m_axis``. Beats of a packet that this die accepted before its reset are lost, so at the partner that packet ends with its closing beat if it was open there, or is missing altogether if none of its beats had arrived.

Flush ends when the link is up, every cut packet has been closed and no raw flit is half-received at either side.

Rules decided here
------------------

* ``cfg_st_flush`` at zero closes a segment after one quiet cycle.
* A beat that waits for TREADY has arrived from the first cycle it is offered, and a beat offered at a closed port has not.
* The closing beat of a cut packet has TDATA and TUSER zero.
* ``stm_reg_cut`` pulses once per closed packet.
* A reset of the unit's own link domain closes nothing at its own ``m_axis``.
* Every ``m_axis`` field except TDATA is zero while TVALID is low, because the output queue has no reset on its words.
* TREADY and ``s_flit_ready`` are low while ``lrst_n`` is low and while ``pwr_port_block`` is high, except for the tail of a packet or flit cut by link loss.

Verification
------------

The unit is looped back to itself in ``dv/unit/cd_axs`` through the same link model as the AXI units. Up to four packets are open at once on random TIDs, beats of different TIDs are interleaved, a third of the packets have sparse TKEEP, TUSER changes every seven beats, and the sink stalls at random. Every beat is checked per TID against what was sent, and after a link loss a packet may only be cut with a closing beat or lost whole. Raw flits are checked beat for beat. Their messages pass through a model of the packer port that takes the next flit's first beat beside a last beat at random and holds each message until it is whole, and it checks that ``stm_pck_raw_busy`` is high while a message is offered. With the link model and the sink never stalling, 40 packets of 4 KiB leave ``m_axis`` at 0.929 beats per cycle (``+SEED=1``), against the 16/17 limit of the segment header. The bound checker ``cd_stm_chk.sv`` asserts the handshake rules, the message framing, the closed inputs and the queue bounds.

The transmit half also has a unit testbench of its own, ``dv/unit/cd_stm``, which drives ``cd_stm_tx`` with the shared stager and builder and parses every ST message at a model of the packer port. That model fails when ``valid`` drops inside a message, and every packet the port took must come out whole. The case ``port_hold`` cuts a packet by a link loss and offers the next packet of the same TID right behind the cut packet's last beat while the port is still flushing. The case fails unless the next packet was seen waiting while that last beat sat in the input register. No other beat may pass the closed port, and exactly the last beats of the two cut packets are dropped. Two cases cover the flush time with ``cfg_st_flush`` at 32, while the packer model stalls for long stretches:

================  =================================================================  ===========================================================
Case              Stimulus                                                           Fails unless
================  =================================================================  ===========================================================
quiet_queue_full  one packet of 48 single beats, 38 to 70 quiet cycles apart,        a beat offered after the quiet time waited behind a beat
                  packer stalled for 900 to 1,400 cycles at a time                   held in front of the full descriptor queue
quiet_held_beat   three packets of 200 to 400 beats at full rate, packer stalled     a beat waited in the input register for longer than the
                  for 100 to 160 cycles at a time                                    quiet time
================  =================================================================  ===========================================================

In every case the parser matches each segment with the beats taken at the port and the quiet cycles before each beat was first offered. A segment may not hold a beat that came after the quiet time, and a segment that ends before TLAST and 16 beats must be followed by a beat of another key, a dropped beat or a beat that came after the quiet time. The case ``random`` sends 400 packets on four TIDs with their beats interleaved and half of them with sparse TKEEP, so segments close at TLAST, at 16 beats, on a key change and after the quiet time (``cfg_st_flush`` of 6). The packer model takes beats in 100, 70 and 100 percent of cycles in three phases and a next beat in 100, 60 and 0 percent, and the case fails unless a next beat was taken at least once.
