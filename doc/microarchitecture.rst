Cordierite-D2D microarchitecture
================================

The adapter is twelve units under ``cd_top``. Local traffic enters at cd_axs (AXI reads and writes), cd_axm (responses of the far side) and cd_stm (streams and raw flits), which stage whole messages and offer them to cd_pck. cd_pck packs them into flit payloads under the credits kept by cd_crd. cd_rtx numbers, stores, checks and replays flits, and cd_lan scrambles and stripes them over the lanes. On the receive side cd_lan deskews and descrambles, cd_rtx frames and checks the flits and passes accepted payloads to cd_upk, which buffers them per class and delivers messages to their consumers. cd_trn trains the link, cd_pwr runs the power states and clock enables, cd_sbd carries the sideband and cd_reg holds the registers and counters.

Clocking
--------

``lclk_core`` is ``lclk`` behind the domain clock gate, which closes in SLEEP and OFF. ``lclk_tx`` is ``lclk_core`` behind the transmit gate, which closes in STANDBY and clocks only the transmit half of cd_lan. cd_pwr and the link-domain half of cd_reg run on the ungated ``lclk``. The link domain reset is ``lrst_n`` and ``arst_n`` combined with the OFF hold from cd_pwr, released through a reset synchronizer.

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

A source packs the slots of a message densely: the header is slot 0 of the first beat, and the side slots and data slots follow it with no gap, so every beat but the last carries four slots. A message of four 64-byte reads (17 slots) is then beats of 4, 4, 4, 4 and 1 slots, and a 64-byte write with its header is 4 and 1. cd_pck takes the last beat of one message and the first beat of the next in the same cycle when they fit, so back-to-back messages enter at up to 3.75 slots a cycle, the rate of the link. The one exception is cd_upk's RSP port to cd_axs, which delivers the R header on a 128-bit ``hdr`` output beside the first data beat, with ``first`` set on that beat. A message of four 64-byte reads then takes four beats on the port rather than five. A source offers a message only when it is staged whole and then never drops ``valid`` until its last beat, so cd_pck can take one beat per cycle once it has started a message. The B source is a single slot (``axm_pck_b_data``, 128 bits) and the B sink is one response per handshake.

Flit payload interfaces
-----------------------

``pck_rtx`` carries a data flit payload as four beats, ``beat`` 0 to 3, where beat ``b`` holds slots ``4b`` to ``4b+3`` and the fourth slot of beat 3 is zero. Every payload holds at least one message. ``rtx_upk`` carries the payload of every data flit accepted in order, as four beats on consecutive cycles with no backpressure. Control flits, duplicates and flits with a CRC error never reach cd_upk. ``pck_rtx_pending`` is high while cd_pck has started a message whose slots have not all gone to cd_rtx, so a data flit is on its way. cd_rtx does not start a control flit for owed ACKs or credits then, because the data flit carries them, but a NAK or an answer to a NAK still goes at once.

``rtx_lan`` carries wire beats (header, slots and CRC, not yet scrambled). ``lan_rtx_ready`` is high in cycles in which cd_lan takes a beat: every cycle at x16, every second at x8 and every fourth at x4. A cycle with ``lan_rtx_ready`` high and no valid beat becomes an idle beat. ``lan_rtx`` carries every received wire beat, idle beats included, after deskew, descrambling and the width gearbox; ``valid`` is low while the receive path is not in data mode.

Credit interfaces
-----------------

``crd_rtx_credits`` (class ``c`` at bits ``8c+7:8c``), ``crd_rtx_starved`` and ``crd_rtx_reclaim`` go into the header of every transmitted flit. ``crd_rtx_owed`` is high while a credit update is due, and cd_rtx then sends a control flit if no data flit is going out. ``rtx_crd_hdr_valid`` pulses for every received flit with a good CRC, data or control, with that header's credits, starved flags and reclaim bit. ``crd_pck_avail`` gives the slots the sender may still use per class (10 bits each), and ``pck_crd_use_*`` charges a message's slots in the cycle cd_pck commits to it. ``upk_crd_row_free`` pulses once for each row of a class whose last slot has been read, ``crd_upk_limit`` is the cumulative row grant per class that cd_upk checks arrivals against, and ``upk_crd_lm_*`` passes a received credit-release LM to cd_crd. ``crd_pck_lm_*`` is a credit-release LM for cd_pck to send.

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
