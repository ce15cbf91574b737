Cordierite-D2D microarchitecture
================================

The adapter is thirteen units under ``cd_top``. Local traffic enters at cd_axs (AXI reads and writes), cd_axm (responses of the far side) and cd_stm (streams and raw flits), which stage whole messages and offer them to cd_pck. cd_pck packs them into flit payloads under the credits kept by cd_crd. cd_rtx numbers, stores, checks and replays flits, cd_fec adds the Reed-Solomon parity when FEC is on, and cd_lan scrambles and stripes them over the lanes. On the receive side cd_lan deskews and descrambles, cd_fec frames and corrects the windows when FEC is on, cd_rtx frames and checks the flits and passes accepted payloads to cd_upk, which buffers them per class and delivers messages to their consumers. cd_trn trains the link, cd_pwr runs the power states and clock enables, cd_sbd carries the sideband and cd_reg holds the registers and counters.

Clocking
--------

``lclk_core`` is ``lclk`` behind the domain clock gate, which closes in SLEEP and OFF. ``lclk_tx`` is ``lclk_core`` behind the transmit gate, which closes in STANDBY and clocks only the transmit half of cd_lan. cd_pwr and the link-domain half of cd_reg run on the ungated ``lclk``. The link domain reset is ``lrst_n`` and ``arst_n`` combined with the OFF hold from cd_pwr. It is asserted at once and released through a reset synchronizer, which also waits until the ``aclk`` side has seen the reset as ``lnk_in_reset``. A short pulse on ``lrst_n`` therefore still reaches cd_sbd, cd_pwr and cd_reg, and the ``aclk`` half of every crossing is in reset before the ``lclk`` half leaves it. Flops outside the link reset (the ``aclk`` side of cd_sbd and the link half of cd_reg, except its TRAIN and DISABLE hold flops, which share cd_trn's reset) never sample a link-domain flop directly, because the reset clears those between their clock edges. They take such signals through a ``cd_sync`` or through a ``cd_async_fifo`` whose cross resets are clocked.

Message interfaces
------------------

Every source hands cd_pck whole messages, and cd_upk hands every consumer whole messages, over one common beat interface.

============  =====  ==================================================================
Signal        Width  Meaning
============  =====  ==================================================================
``valid``     1      a beat is offered
``ready``     1      the beat is taken
``data``      512    up to four slots, slot 0 at bits 127:0
``cnt``       3      slots in this beat, 1 to 4
``last``      1      last beat of the message
``len``       7      sources only: slots in the whole message, stable from first to last beat
``first``     1      consumers only: the header beat
============  =====  ==================================================================

A source packs the slots of a message densely: the header is slot 0 of the first beat, and the side slots and data slots follow it with no gap, so every beat but the last carries four slots. A message of four 64-byte reads (17 slots) is then beats of 4, 4, 4, 4 and 1 slots, and a 64-byte write with its header is 4 and 1. The raw flit source of cd_stm packs the same way (4, 4, 4, 4 and 1).

One beat a cycle from one source would hold a stream of 17-slot messages to 3.4 slots a cycle against the link's 3.75, so the WR, RSP and ST sources also offer the first beat of their next message beside a last beat, on a second set of the same signals with the suffix ``next`` (``next_valid``, ``next_data``, ``next_cnt``, ``next_last``, ``next_len`` and ``next_ready``). ``next_valid`` is high only while ``valid`` and ``last`` are, and ``next_ready`` is asserted only together with ``ready``, so cd_pck takes either the last beat alone or the last beat and the next first beat in one cycle. cd_pck takes the pair when the class would win the round robin at that boundary anyway and its credits hold a largest message, so credit charge and the weighted round robin still act on whole messages. Back-to-back messages of one class then enter at up to 4.25 slots a cycle for 17-slot messages, and the packer, not the source, sets the rate. The RD source sends one-slot messages and has no ``next`` set. The raw flit source has the ``next`` set too (``stm_pck_raw_next_*``).

Each source with a builder also drives ``busy`` (``axs_pck_wr_busy``, ``axm_pck_rsp_busy``, ``stm_pck_st_busy`` and ``stm_pck_raw_busy``), which is high while it holds any part of a message it has not yet handed to cd_pck: a staged beat, a closed segment waiting for the builder, or beats in the builder. A stream's ``valid`` drops for a few cycles between two messages, while ``busy`` stays high, so cd_pck counts the class as busy toward cd_crd (``pck_crd_busy``) and its lent rows are not released in mid-stream.

A source offers a message only when it is staged whole and then never drops ``valid`` until its last beat, so cd_pck can take one beat per cycle once it has started a message. cd_upk's RSP port to cd_axs delivers the R header on a 128-bit ``hdr`` output beside the first data beat, with ``first`` set on that beat, so a message of four 64-byte reads takes four beats on that port rather than five. The RAW port to cd_stm works the same way: cd_upk keeps the RAW header, which holds only the opcode, and sends the flit as four beats of four data slots. The B source is a single slot (``axm_pck_b_data``, 128 bits) and the B sink is one response per handshake.

Message builder
---------------

The WR source of cd_axs, the RSP source of cd_axm and the ST source of cd_stm share ``cd_msg_build``, which sits behind the segment staging ``cd_seg_stage``. The stager in front of it forms the header from its descriptor queue and gives the builder the header slot, the side slot count, the side row and the start and length of the data in the staging RAM. The builder reads one group a cycle from the staging RAMs (a side row of up to four slots or a data beat), so a message with ``g`` groups takes ``g`` cycles and the next message starts in the cycle after.

The emission stage packs the slots of a message densely into a beat queue of eight entries. The queue data sits in small RAMs, one per slot (8 x 128 each), so the emission stage needs no register for slots left over from one group. It rotates each group by the current slot position and writes each slot RAM either into the open entry (slots at or above the position) or into the entry behind it (slots below it). The header is slot 0 of a message's first entry and has RAMs of its own, written in the cycle the message starts. An entry is pushed when its fourth slot is written or the message ends, so the last group can push two entries. For example, a 64-byte R segment under its header fills slots 1 to 3 of one entry and slot 0 of the next in the cycle its data beat is read, and both entries are pushed.

The slot RAMs and header RAMs are kept twice. One copy is read at the head and gives ``data``, and the other is read at the entry behind it and gives ``next_data``. The next copy only serves first beats, so it has no slot 0 RAM. Every RAM is read in every cycle at the addresses after this cycle's pops, so an entry written in cycle ``t`` can be offered from cycle ``t+2``. The ``cnt``, ``last``, ``first`` and ``len`` fields of each entry are reset flops, so those outputs are known after reset with ``valid`` low, and only ``data`` may be unknown.

A group is read only while the queue has room for two entries behind the group in flight. A first beat is offered only once the beat behind it can be offered too, or when it is itself the last. A message can miss a push in one cycle, after a side tail that completes no entry (five or six side slots) or an issue stall, and the beats ahead of it can leave two a cycle at message boundaries, so without that rule ``valid`` could drop inside a message. A message without side slots pushes an entry in every cycle of its emission, and with at most one beat ahead of its first beat the queue is too short for an issue stall. Its first beat therefore goes a cycle earlier, once the beat behind it is written and the one after that is written or in the emission stage. ``next_valid`` follows the same rules for the next message's first beat.

The R stager reads ``bld_low``, which is high while at most ``LOW_BEATS`` entries are queued or being written, to decide whether to wait for more segments. cd_axm sets ``LOW_BEATS`` to 4, the default is 1. An R message started then can offer its first beat in the cycle the last beat of the message ahead is offered, so cd_pck can take the pair and back-to-back R messages reach it with no empty cycle. The builder's ``bld_busy`` is high while any message is being read or any entry is queued, and each source adds its staging and descriptor queues to it for ``busy``.

Flit payload interfaces
-----------------------

``pck_rtx`` carries a data flit payload as four beats, ``beat`` 0 to 3, where beat ``b`` holds slots ``4b`` to ``4b+3`` and the fourth slot of beat 3 is zero. With FEC on (``trn_fec_on``) the third slot of beat 3 is zero as well, on ``pck_rtx`` and on ``rtx_upk``, and cd_upk must skip it, because a message that continues into the next flit continues at its slot 0. Every payload holds at least one message. ``rtx_upk`` carries the payload of every data flit accepted in order, as four beats on consecutive cycles with no backpressure. Control flits, duplicates and flits with a CRC error never reach cd_upk. ``pck_rtx_pending`` is high while cd_pck has started a message whose slots have not all gone to cd_rtx, while a source offers a header that fits, and while a class is between two messages of a stream (its ``busy`` high after a beat was taken), so a data flit is on its way. cd_rtx then starts a control flit only for an answer or with a full replay buffer, and for at most 32 cycles holds every other owed ACK and credit update, large ones too, for that data flit. cd_rtx does not start a control flit for owed ACKs or credits then, because the data flit carries them, but a NAK or an answer to a NAK still goes at once.

``rtx_lan`` carries wire beats (header, slots and CRC, not yet scrambled). ``lan_rtx_ready`` is high in cycles in which cd_lan takes a beat: every cycle at x16, every second at x8 and every fourth at x4. A cycle with ``lan_rtx_ready`` high and no valid beat becomes an idle beat. ``lan_rtx`` carries every received wire beat, idle beats included, after deskew, descrambling and the width gearbox; ``valid`` is low while the receive path is not in data mode. ``lan_rtx_data_mode`` is high while the receiver is synchronised and delivering beats, and cd_rtx drops a window that is still open when it falls.

cd_fec sits on both paths. On transmit, cd_rtx drives ``rtx_fec_valid``, ``rtx_fec_data`` and ``rtx_fec_sof`` (beat 0 of a flit) into cd_fec, which drives cd_lan, and ``lan_fec_ready`` passes straight through to cd_rtx as ``fec_rtx_ready``. With FEC off cd_fec is a wire, and with FEC on it holds each beat for one ready cycle while it writes the parity into beat 3. On receive, cd_lan's beats go to both cd_rtx and cd_fec, and cd_rtx reads its beats from cd_fec only while ``trn_fec_on`` is high. cd_fec marks each beat with its window (``fec_rtx_flit``, ``fec_rtx_beat``) and gives every window a verdict in the cycle after its beat 3, the same cycle in which cd_rtx judges the CRC. A window with ``fec_rtx_drop`` is never judged, and one with ``fec_rtx_uncorr`` fails as a CRC error. The same verdict (``fec_reg_end``, ``fec_reg_corrected``, ``fec_reg_uncorr``) feeds the FEC counters in cd_reg.

Credit interfaces
-----------------

``crd_rtx_credits`` (class ``c`` at bits ``8c+7:8c``), ``crd_rtx_starved`` and ``crd_rtx_reclaim`` go into the header of every transmitted flit. ``crd_rtx_owed`` is high while a credit update is due, and cd_rtx then sends a control flit if no data flit is going out. ``rtx_crd_hdr_valid`` pulses for every received flit with a good CRC, data or control, with that header's credits, starved flags and reclaim bit. ``crd_pck_avail`` gives the slots the sender may still use per class (10 bits each), and ``pck_crd_use_*`` charges a message's slots in the cycle after cd_pck commits to it, while ``pck_crd_busy`` keeps cd_crd from releasing rows of that class. ``upk_crd_row_free`` pulses once for each row of a class whose last slot has been read, ``crd_upk_limit`` is the cumulative row grant per class that cd_upk checks arrivals against, and ``upk_crd_lm_*`` passes a received credit-release LM to cd_crd. ``crd_pck_lm_*`` is a credit-release LM for cd_pck to send.

Training interface
------------------

cd_trn drives the lane modes of cd_lan.

=====  ==========  ======================================================  ===============================================
Code   Mode        Transmit                                                Receive
=====  ==========  ======================================================  ===============================================
0      QUIET       zero words                                              ignored
1      ALIGN       ALIGN words on all 18 lanes                             find ALIGN on each lane, report far lane number
2      LTEST       LTEST header and pattern on all 18 lanes                check the pattern on each lane
3      MARKER      MARKER words on the mapped lanes                        deskew on the marker count
4      DATA        SYNC once on every active lane, then scrambled beats    wait for SYNC, then descrambled beats
=====  ==========  ======================================================  ===============================================
