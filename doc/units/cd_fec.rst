cd_fec forward error correction
===============================

cd_fec adds a Reed-Solomon code to every flit on the wire when FEC is on. ``cd_fec_tx`` sits between cd_rtx and cd_lan and writes 16 parity bytes into slot 14 of each flit. ``cd_fec_rx`` sits between cd_lan and cd_rtx, frames the received beats, checks every window against the code and corrects one symbol per codeword. cd_rtx computes both CRC fields with the parity bytes taken as zero, so the code protects the CRC fields like any other byte, and a corrected flit then passes the CRC check. The top module ``cd_fec`` holds one of each.

The code
--------

The code, the interleave of the eight codewords over the wire bytes and the symbol order are given in FEC option in the interface specification. In short, codeword ``i`` holds the wire bytes ``b`` with ``b mod 8 = i``, its 30 data bytes in wire order are symbols 0 to 29, and its two parity bytes (in wire bytes 236 to 251) are symbols 30 and 31, with symbol ``j`` the coefficient of x^(31-j). Codewords 4 to 7 end their data with a byte of the second CRC field, which sits after their parity on the wire, so their last beat is taken in a different order (``syn_swap``).

The receiver computes the syndromes S1 = r(alpha) and S2 = r(alpha^2) of each received codeword r. Both zero means the codeword is clean. Both non-zero gives a single error at degree d with X = alpha^d = S2/S1 and value Y = S1^2/S2, which we correct when d is 31 or less. Any other case (one syndrome zero, or d beyond the shortened code) makes the codeword uncorrectable.

Transmitter
-----------

``cd_fec_tx`` encodes every flit that cd_rtx sends, whether new, replayed or control. cd_rtx marks beat 0 of each flit with ``rtx_fec_sof``, and the three beats after it complete the flit. We accumulate the syndromes of beats 0 to 2 as they pass, with the same eight-codeword syndrome step (``cd_fec_syn_beat``, eight ``cd_fec_syn``) that the receiver uses. When beat 3 passes we finish the syndromes with the parity bytes taken as zero, solve for the two parity symbols of each codeword and write them into beat bytes 44 to 59 (wire bytes 236 to 251). The values of those bytes from cd_rtx are ignored. Idle beats pass unchanged.

The stage moves only in cycles in which ``lan_fec_ready`` is high, and ``fec_rtx_ready`` is ``lan_fec_ready`` passed straight through. With FEC on the stage is one register, so a beat taken from cd_rtx in one ready cycle is presented to cd_lan from the next cycle and leaves at the next ready cycle (one cycle later at x16). With FEC off the register is bypassed and the outputs follow the inputs in the same cycle. While ``trn_link_up`` is low the register is emptied and the flit count restarts, as the cd_rtx pipeline is flushed. Without that, the beat it held when the link dropped would go out as the first beat after the next SYNC. An idle beat from cd_rtx inside a flit also ends the flit, because cd_rtx cuts a flit short on a source hole and sends idle beats in its place.

========================  =========  =========================================================
Port                      Direction  Description
========================  =========  =========================================================
``lclk``                  in         link clock
``lrst_n``                in         asynchronous reset, active low
``cfg_fec_en``            in         FEC on, changed only while the link is down
``trn_link_up``           in         link up, the register is emptied while it is low
``rtx_fec_valid``         in         beat from cd_rtx holds flit data (low for an idle beat)
``rtx_fec_sof``           in         beat 0 of a flit, with ``rtx_fec_valid``
``rtx_fec_data[511:0]``   in         beat from cd_rtx
``fec_rtx_ready``         out        equal to ``lan_fec_ready``
``fec_lan_valid``         out        beat to cd_lan holds flit data
``fec_lan_data[511:0]``   out        beat to cd_lan, parity in bytes 44 to 59 of beat 3
``lan_fec_ready``         in         cd_lan takes a beat in this cycle
========================  =========  =========================================================

The inputs must hold while ``lan_fec_ready`` is low, and the four beats of a flit are taken in four successive ready cycles.

Receiver
--------

Framing
~~~~~~~

``cd_fec_rx`` frames the descrambled beats from cd_lan, so cd_rtx takes its windows from us. Outside a window, a beat starts a window of four beats when its type byte is non-zero. With FEC on, a beat whose type byte is zero also starts a window when bytes 1 to 7 hold at least two set bits between them. A bit error that clears the type byte of a flit therefore still starts the window, and the code repairs the type byte. An idle beat with a single bit error in bytes 1 to 7 does not start one. A beat outside every window is an idle beat.

Fast path
~~~~~~~~~

Every beat leaves one cycle after it arrives, marked with its window and beat index, and the syndromes of each codeword are accumulated beside the beats. ``fec_rtx_end`` gives the verdict of a window in the cycle after its beat 3 has left, which is the same latency with FEC on and off. A clean window has ``fec_rtx_drop`` low. With FEC off every window has a clean verdict.

A window with a non-zero syndrome has ``fec_rtx_drop`` high at its fast-path verdict. cd_rtx drops such a window without a CRC count or a NAK, because we send it again.

Correction path
~~~~~~~~~~~~~~~

Every received beat is also written to a 16-entry hold buffer. After a window with a non-zero syndrome, we send that window again from the hold buffer with one symbol per codeword corrected, followed by the beats that arrived behind it. These beats have ``fec_rtx_resend`` high. The window's first beat comes out four cycles after its fast-path verdict at the earliest, because the decoder needs three cycles and the buffer read one more. Later windows on this path are corrected as well and get their verdict in the cycle after their beat 3, as on the fast path. The output has no beat in the cycles where a window waits for its decoder.

Every beat goes out once on the correction path, so the path keeps its delay until idle beats take it up. When an idle beat arrives while the buffer is empty and no read is under way, that idle beat goes out on the fast path and the fast path takes over from it. Any other idle beat is written to the buffer if fewer than four idle beats of the same run have gone in, and is dropped otherwise. Every run of idle beats therefore reaches cd_rtx with at least four beats (or whole, if shorter), which its NAK rearm and discard rules count on. At x8 and x4 the cycles without a beat let the buffer drain as well.

A window that is resent carries its result at ``fec_rtx_end``:

==========================  ========================================================================
Result                      Outputs at ``fec_rtx_end``
==========================  ========================================================================
clean or corrected          ``fec_rtx_corrected`` = codewords corrected (0 to 8), other flags low
corrected type byte zero    ``fec_rtx_drop`` high, ``fec_rtx_corrected`` as above
uncorrectable               ``fec_rtx_uncorr`` high, ``fec_rtx_corrected`` zero, beats unchanged
==========================  ========================================================================

A window is uncorrectable when any of its codewords is, and then none of its codewords is corrected. cd_rtx treats it as a CRC error. A window whose type byte decodes to zero (four idle beats with an error in the first type byte) is dropped without a NAK or CRC count. The same holds for a clean window with a zero type byte on the fast path. ``fec_rtx_corrected`` and ``fec_rtx_uncorr`` go to cd_rtx, which passes them on to ``CD_FEC_CORR`` and ``CD_FEC_UNCORR`` for the windows its framer takes. Both are zero on the fast-path verdict of a window that is resent.

Data mode
~~~~~~~~~

In a cycle in which ``lan_fec_data_mode`` is low the input beat is ignored and the framer starts afresh with the next beat in data mode. Every window whose four beats arrived before that cycle is still decoded and judged. A window on the fast path whose beat 3 has arrived gets its verdict as usual, and the correction path goes on sending what the hold buffer holds, windows with their corrections and verdicts and idle beats alike, until the buffer is empty. The fast path is then in use again. The drain ends within 32 cycles of the end of data mode, because the buffer holds 16 beats and the last window needs its three decoder cycles.

A window cut short by the end of data mode is dropped. If it is on the fast path its first beats have already gone out, so ``fec_rtx_end`` and ``fec_rtx_drop`` are high in the next cycle and nothing more of it is sent. cd_rtx drops it without a count. On the correction path none of its beats has gone out, and they are removed from the buffer unsent.

For example, say the partner's transmitter stops for a retrain in the middle of a flit while we hold two erred windows for correction, and data mode ends on the zero words that follow. The two windows leave the buffer after data mode has ended, each with its verdict, so each counts in ``CD_FEC_CORR`` or ``CD_FEC_UNCORR`` and an uncorrectable one is a CRC error to cd_rtx. The first beats of the cut flit are removed unsent. cd_rtx frames our beats whatever the data mode, for as long as the link is ACTIVE and its own error run has not stopped it. A retrain asked by the partner takes our link out of ACTIVE only when its TRAIN_REQ has come over the sideband, and a sideband frame takes far longer than the drain. Every flit that is not acknowledged is replayed after the retrain, and cd_rtx drops the copy of a drained flit it has already accepted as a duplicate.

If data mode comes back while the drain is under way, the new beats are written to the buffer behind it and go out on the correction path until an idle beat finds the buffer empty, as they would in data mode. FEC may have been switched off in the gap. With FEC off the syndromes are held at zero, so a window that passes on the correction path then is sent unchanged with a clean verdict.

Ports
~~~~~

Cycle ``c`` is the cycle in which the beat arrives and ``c3`` the cycle in which beat 3 of the window arrives.

===========================  =========  ===================================================================
Port                         Direction  Description and timing
===========================  =========  ===================================================================
``lclk``                     in         link clock
``lrst_n``                   in         asynchronous reset, active low
``cfg_fec_en``               in         FEC on, changed only while ``lan_fec_data_mode`` is low
``lan_fec_valid``            in         a descrambled beat arrives
``lan_fec_data[511:0]``      in         descrambled beat
``lan_fec_data_mode``        in         lanes carry flits and idle beats
``fec_rtx_valid``            out        beat out, in cycle ``c + 1`` on the fast path
``fec_rtx_data[511:0]``      out        beat, corrected when it comes from the correction path
``fec_rtx_flit``             out        the beat belongs to a window
``fec_rtx_beat[1:0]``        out        beat index in the window, 0 to 3
``fec_rtx_resend``           out        the beat comes from the correction path
``fec_rtx_end``              out        window verdict, one cycle after its beat 3 left (``c3 + 2`` on the
                                        fast path)
``fec_rtx_drop``             out        with ``fec_rtx_end``: drop the window without a count or NAK
``fec_rtx_uncorr``           out        with ``fec_rtx_end``: the window is uncorrectable (a CRC error)
``fec_rtx_corrected[3:0]``   out        with ``fec_rtx_end``: codewords corrected, one symbol each
===========================  =========  ===================================================================

On the correction path the first beat of the resent window leaves in cycle ``c3 + 6`` at the earliest, and ``fec_rtx_valid`` may be low between beats. Between two ``fec_rtx_end`` pulses there is always a window's four beats, except for a window cut by the end of data mode.

Residual rate
-------------

An error pattern that the code cannot repair shows up as an uncorrectable window and costs a replay, as a CRC error did without FEC. What the code cannot help is framing. When an idle beat takes a bit error in its type byte, it starts a window of its own, and if a flit follows within three beats, that window takes the flit's first beats and is uncorrectable, so the flit is lost and replayed. At a bit error rate of 1e-5 this happens to about 3 x 8 x 1e-5 = 2.4e-4 of the flits that follow idle beats. Back-to-back flits are not affected. With FEC on, an idle beat also starts a window when an error sets two or more bits in its bytes 1 to 7. For independent bit errors this is far rarer, but a burst that hits one of those bytes does it as easily as a type byte error.

Checker
-------

``cd_fec_chk.sv`` is bound into ``cd_fec``. It asserts that the four beats of a flit arrive in order at the transmitter, that the transmitter's inputs hold while ``lan_fec_ready`` is low, that the receiver's outputs keep the beat order of every window with one verdict after each beat 3, that the hold buffer never overflows, and that the correction path gives way to the fast path only at an idle beat or at the end of a drain. Out of data mode it checks that only the correction path sends, that a window open on the fast path is cut, and that the drain is over within 32 cycles.

Proofs
------

The SymbiYosys tasks in ``cd_fec_dec.sby`` and ``cd_fec_syn.sby`` prove the datapath of one codeword for both layouts (codewords 0 to 3, and 4 to 7 with their CRC byte last). The encoder built from ``cd_fec_syn`` and ``cd_fec_par`` gives a codeword for every message, every syndrome step is linear, and for every single symbol error (any message, any of the 32 positions, any non-zero value) ``cd_fec_dec`` with ``cd_fec_fix`` returns the sent codeword with the error flagged as corrected. A clean codeword passes unchanged with no correction.

Tables
------

The log, antilog and inverse tables of GF(2^8) are in ``cd_fec_table.vh``, written by ``cd_fec_table.py``. Run ``python3 cd_fec_table.py > cd_fec_table.vh`` in ``rtl/cd_fec`` to regenerate it.
