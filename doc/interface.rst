Cordierite-D2D interface specification
======================================

Cordierite-D2D joins two dies over 16 data lanes and two repair lanes. Each die has one ``cd_top``, and the two are identical. Local AXI4, AXI4-Stream and raw flit traffic is cut into 16-byte slots, packed into 256-byte flits, protected by CRC-32 and a go-back-N replay, striped over the lanes and rebuilt on the far die. This document gives everything that can be seen at the ports and registers, and the wire formats between the two dies, so that the adapter can be verified without reading its RTL. The localparam files ``cd_flit_defs.vh``, ``cd_msg_defs.vh`` and ``cd_reg_defs.vh`` hold the same numbers under the names used here. It describes version 1.1 of the adapter, which ``CD_ID`` reports as major version 1, minor version 1 and patch level 0.

Clocks, resets and power domains
--------------------------------

============  =======  ==============================================================
Clock         Rate     Logic
============  =======  ==============================================================
``lclk``      480 MHz  every datapath unit, the AXI, stream and raw flit ports, PHY
``aclk``      100 MHz  APB4, Q-Channel, sideband, registers, SLEEP and OFF control
============  =======  ==============================================================

``lrst_n`` and ``arst_n`` are active low and asynchronous, and each is released through a reset synchronizer. The link domain is held in reset while ``arst_n`` is low, because its configuration lives in the auxiliary domain. The two clocks are unrelated. All crossings sit in cd_sbd, cd_pwr and cd_reg.

A reset of one domain alone behaves as follows.

=====================  ======================================================================================
Event on die A         Outcome
=====================  ======================================================================================
``lrst_n`` alone       A's link layer returns to its reset state and the link is DOWN on A. A's auxiliary
                       domain keeps running, sees the link domain in reset and sends LINK_DOWN on the
                       sideband. Die B treats LINK_DOWN as link loss (see below). Registers on A keep their
                       values. After release both dies stay DOWN until TRAIN is written on either die.
``arst_n``             Both domains of A reset, registers return to their reset values. A's sideband opens
                       with a RESET frame, which B treats as link loss. Both dies stay DOWN until TRAIN is
                       written again.
Link loss on a die     Every outstanding AXI transaction at its cd_axs completes with SLVERR (reads with all
                       remaining beats and RLAST); new AXI requests are accepted and answered with SLVERR
                       until the link is ACTIVE again; cd_axm finishes an open write burst with zero-strobe
                       beats and drops the responses of transactions it had issued; open stream packets are
                       closed at m_axis (see Stream); sequence numbers, replay buffers and credits are
                       reinitialised on both dies before the next training completes.
=====================  ======================================================================================

While a domain is in reset none of its ports accepts a transfer: every ``*ready`` of the link domain is low and every ``*valid`` it drives is low, and APB answers only when ``arst_n`` is high. The first cycle after the reset synchronizer releases is a normal cycle: an AXI request in that cycle is accepted and answered with SLVERR because the link is DOWN, a stream beat waits because ``s_axis_tready`` is low, and an APB access completes normally. A transfer that die A's link-domain ports had accepted before a reset of that domain is lost with the domain's state and gets no response, so the AXI, stream and raw flit agents on those ports must be reset with it. Die B completes its own transactions as link loss describes.

Top-level ports
---------------

All ports are synchronous to ``lclk`` except APB, Q-Channel, ``irq``, ``link_pwr_en`` and the sideband, which belong to ``aclk``.

=============================  ===  =====  ================================================================
Port                           Dir  Width  Description
=============================  ===  =====  ================================================================
``lclk``, ``lrst_n``           in   1      link clock and reset
``aclk``, ``arst_n``           in   1      auxiliary clock and reset, always on
``cg_test_en``                 in   1      forces every clock gate open (scan)
``s_axi_*``                    --   --     AXI4 subordinate, see AXI ports
``m_axi_*``                    --   --     AXI4 manager, see AXI ports
``s_axis_*``, ``m_axis_*``     --   --     AXI4-Stream in and out, see Stream ports
``s_flit_data``                in   512    raw flit beat; four beats make one 256-byte flit
``s_flit_valid/ready``         --   1      raw flit handshake
``m_flit_data``                out  512    raw flit beat out
``m_flit_last``                out  1      fourth beat of a raw flit
``m_flit_valid/ready``         --   1      raw flit handshake
``paddr``                      in   12     APB4 byte address
``psel``, ``penable``          in   1      APB4 control
``pwrite``                     in   1      APB4 direction
``pwdata``, ``pstrb``          in   32, 4  APB4 write data and byte strobes
``pprot``                      in   3      ignored
``prdata``                     out  32     APB4 read data
``pready``, ``pslverr``        out  1      APB4 response
``qreqn``                      in   1      Q-Channel request, active low
``qacceptn``, ``qdeny``        out  1      Q-Channel response
``qactive``                    out  1      Q-Channel activity
``irq``                        out  1      level interrupt, OR of CD_ERR_STS and CD_IRQ_EN
``link_pwr_en``                out  1      power switch enable for the link domain, low in OFF
``phy_tx_data``                out  576    lane ``l`` transmit word at bits ``32l+31:32l``
``phy_rx_data``                in   576    lane ``l`` receive word
``phy_pwr_req``                out  36     lane ``l`` power request at bits ``2l+1:2l`` (P0 to P3)
``phy_pwr_ack``                in   36     lane ``l`` power state reached, same encoding
``phy_pll_lock``               in   18     lane PLL locked
``phy_rx_eidle``               in   18     lane receiver sees electrical idle
``sb_tx_clk``, ``sb_tx_data``  out  1      sideband transmit clock and data
``sb_rx_clk``, ``sb_rx_data``  in   1      sideband receive clock and data
=============================  ===  =====  ================================================================

AXI ports
~~~~~~~~~

Both AXI4 ports use the signal set of the AMBA AXI4 specification with 512-bit data, 48-bit address, 8-bit ID and 8-bit AWUSER, WUSER, BUSER, ARUSER and RUSER. AxLOCK is one bit. QoS, region, cache, prot, lock and user travel to the far port unchanged. The subordinate accepts 128 reads and 64 writes outstanding and holds ARREADY or AWREADY low beyond that. A read is outstanding from its AR handshake until its RLAST beat is taken at ``s_axi``, and a write from its AW handshake until its B is taken, so responses that wait at the port for RREADY or BREADY still count. All burst types, lengths from 1 to 256 beats (16 for WRAP and FIXED), sizes up to 64 bytes and any strobes are carried. Write data may arrive before or after its AW, as AXI4 allows. How many bursts of write data the write staging takes ahead of their AW is free, never more than 128, and WREADY is low beyond that.

After a link loss cd_axs stays in error mode, answering new requests with SLVERR, until every transaction that was open at the loss has completed and accepted AWs and WLASTs balance again; ARREADY is low while the link is up but error mode lasts. While the ports are closed for a power handshake, cd_axs still takes the W beats of a burst whose AW it has accepted. ``CD_ERR_STS.SLVERR`` is set once for every B and every read burst that cd_axs answers with SLVERR itself, after a link loss or while the link is DOWN. A far SLVERR that passes through does not set it.

With ``CD_LINK_CFG.XMON_EN`` set, cd_axm answers exclusive accesses itself. An exclusive read is issued as a normal read, returns EXOKAY and records a reservation for its ID over the 64-byte lines it touches (eight reservations, one per ID, the oldest replaced). An exclusive write whose ID holds a reservation covering it, untouched by any other write since, is issued and returns EXOKAY; otherwise it is not issued and returns OKAY with BUSER zero. Every issued write clears the reservations it overlaps. The XMON_EN that applies is that of the die whose ``m_axi`` issues the access. A reservation is recorded when the exclusive read is issued at ``m_axi`` and is then the youngest, and a new exclusive read of an ID replaces that ID's reservation. Read beats and the B of a passing exclusive write return EXOKAY where the far memory answered OKAY, and an error response passes unchanged. An exclusive read waits until no other read is outstanding at ``m_axi`` and holds later reads back until its RLAST. A retrain keeps the reservations, because nothing is lost. Link loss clears them all: an exclusive access outstanding at the loss completes with SLVERR at ``s_axi`` like any other, and an exclusive write after the loss fails with OKAY unless a new exclusive read of its ID has made a reservation. With XMON_EN clear, AxLOCK and the responses pass through unchanged.

Stream ports
~~~~~~~~~~~~

``s_axis`` and ``m_axis`` have TDATA (512), TKEEP (64), TLAST, TID (8), TDEST (8), TUSER (8), TVALID and TREADY. TSTRB is not carried. TKEEP may be sparse. TUSER is a per-beat value; the far port reproduces every beat's TDATA, TKEEP, TLAST, TID, TDEST and TUSER exactly, except for the closing beats of packets cut by link loss.

PHY interface
-------------

Each of the 18 lanes carries one 32-bit word each way per ``lclk`` cycle. The PHY delivers word-aligned data, so skew between lanes is a whole number of words. Lane power requests and states use this encoding.

======  ====  =====================================================
State   Code  Lane
======  ====  =====================================================
P0      0     transmitting and receiving, PLL on
P1      1     transmitter in electrical idle, receiver on, PLL on
P2      2     PLL off, no data either way
P3      3     off
======  ====  =====================================================

``phy_pwr_ack`` reports the state the lane has reached. After a change of request the adapter waits until ``phy_pwr_ack`` equals the request, and in P0 also for ``phy_pll_lock``. The transmit word is ignored by the PHY unless the lane is in P0. ``phy_rx_eidle`` is high while the far transmitter of that lane is not in P0. The PHY model's wake time is its P1-to-P0 time.

Lane words
----------

Training words and SYNC are sent unscrambled. Everything else on an active lane is scrambled.

============  ==============================================================  ====================================
Word          Value                                                           Use
============  ==============================================================  ====================================
ALIGN         ``{16'hA11C, 11'b0, physical lane[4:0]}``                       alignment, on all 18 lanes
LTEST header  ``{16'h7E57, 11'b0, physical lane[4:0]}``                       starts the lane test on each lane
LTEST data    keystream of the scrambler seeded with ``seed(physical lane)``  lane test pattern after the header
MARKER        ``{16'hDE5C, count[7:0], 3'b0, logical[4:0]}``                  deskew and lane map, on mapped lanes
SYNC          ``32'h3C5AA5C3``                                                scrambler reseed and start of data
============  ==============================================================  ====================================

The scrambler of each logical lane is additive with a 23-bit LFSR for x^23 + x^18 + 1. For each word, bits 0 to 31 in turn: ``k = s[22] ^ s[17]``, the output bit is ``data[i] ^ k``, then ``s = {s[21:0], k}``. At SYNC the state is set to ``seed(n) = 23'h5A5A5A ^ n``, with ``n`` the logical lane number; the word after SYNC is the first one scrambled. Both data and idle words are scrambled, and the LFSR advances only on words that are transmitted on that lane. A lane in electrical idle neither sends nor advances.

Flits
-----

A flit is 256 bytes. Its first eight bytes are the header, fifteen 16-byte slots follow, and each 128-byte half ends in a CRC-32. The 240 slot bytes fill the flit in order and skip the first CRC field, so slot 7 has four bytes before it and twelve after it. With FEC on, slot 14 holds the parity of the FEC option and carries no message.

==============  ================================================================
Wire bytes      Content
==============  ================================================================
0               type
1               sequence number, data flits only (zero in control flits)
2               cumulative ACK: the last sequence number accepted in order
3 to 7          cumulative credits in rows for RD, WR, RSP, ST, RAW
8 to 123        slots 0 to 6 and bytes 0 to 3 of slot 7
124 to 127      CRC-32 of wire bytes 0 to 123, little-endian
128 to 251      bytes 4 to 15 of slot 7, then slots 8 to 14
252 to 255      CRC-32 of wire bytes 0 to 123 and 128 to 251, little-endian
==============  ================================================================

===========  ================================================================
Type bits    Meaning
===========  ================================================================
1:0          kind: 1 data (sequenced, replayed), 2 control, 3 control with NAK
2            reclaim request
7:3          credit-starved flag of RD, WR, RSP, ST, RAW
===========  ================================================================

Kind 0 never occurs in a flit, so the type byte of a flit is never zero, while an idle beat is zero before scrambling. A NAK travels only in a control flit. Control flits are not sequenced and not replayed, and their slots are all zero. The CRC is the CRC-32 of IEEE 802.3 exactly as zlib's ``crc32()`` computes it over the bytes in wire order (reflected, initial value and final XOR ``0xFFFFFFFF``), stored least significant byte first. The first field covers wire bytes 0 to 123. The second continues the first over wire bytes 128 to 251, so it is the CRC-32 of the 248 bytes 0 to 123 and 128 to 251 in that order, which zlib gives as ``crc32(crc1, bytes 128 to 251)`` where ``crc1`` is the value of the first field. For example, if wire bytes 0 to 123 and 128 to 251 were all zero, the first field would be ``0x15D70E0C`` and the second ``0xBA7BCDC4``. Because the second field depends on the first half, no window made of the halves of two different flits, or of the two halves of one flit in swapped places, passes both checks (except with the probability of a CRC-32 collision). It is recomputed on every transmission, because a replayed flit carries the current ACK and credits.

Beats and lanes
~~~~~~~~~~~~~~~

A flit is four 64-byte beats. Wire byte ``64b + k`` is byte ``k`` of beat ``b``, and beat byte ``k`` sits at bits ``8k+7:8k``. Word ``w`` of a beat is beat bytes ``4w`` to ``4w+3``. At width ``W`` (16, 8 or 4 lanes) a beat takes ``R = 16/W`` cycles and logical lane ``l`` carries beat words ``lR`` to ``lR+R-1`` in successive cycles. At x16 logical lane ``l`` carries word ``l``. Every transmit lane outside the lane map, above the width or an unused repair lane, is in electrical idle (P1) while the link is ACTIVE.

The word after SYNC on a lane is the first word of a beat, and the receiver finds the beat phase only by counting words from the last SYNC it took on every active lane. Word ``n`` after it, counting from 0, is beat word ``lR + (n mod R)``. No other word sets or moves the phase, in either FEC mode.

Between flits the transmitter sends idle beats, which are zero before scrambling. A flit may start on any beat, and flits are sent back to back with no idle beat while data waits. The receiver starts a flit at a beat whose type byte is non-zero and takes exactly four beats. After a CRC error it discards everything until it has seen four successive beats with a zero type byte (back-to-back flits cannot contain such a run), and then resumes framing. The transmitter sends at least six idle beats before every replay.

Framing depends only on the beats. Outside a flit, a beat with a non-zero type byte starts a flit, whether or not the receiver is discarding, and the next three beats complete it. ``CD_CRC_ERRS`` counts every flit framed this way in which either CRC field fails, also while discarding. A damaged flit whose type byte reads zero is not framed at its first beat, so it is counted only if a later beat of it starts a window, which is then counted once.

A good data flit whose sequence number ``s`` differs from the expected one ``e`` is a duplicate when ``(s - e) mod 256`` is 128 to 255 and a gap when it is 1 to 127. An unknown opcode, or an R header with more than 16 beats in all, is a protocol error, and the rest of that flit is discarded. After an arrival beyond its grant, a class drops every later arrival until the link layer is initialised.

Messages
--------

Every message begins with a header slot whose byte 0 is its opcode. Slot byte ``k`` sits at bits ``8k+7:8k``. An opcode of zero ends the flit: the remaining slots are zero and carry nothing. A message may continue into the next data flit, and messages never interleave. The slots of a message are, in order: the header, any side slots, then the data slots, four per 512-bit beat.

======  ====  =====  =========================================================================
Opcode  Code  Class  Slots
======  ====  =====  =========================================================================
AR      0x01  RD     1
AW      0x02  WR     1 + side + 4 x beats (first segment of a write; carries the whole AW)
WC      0x03  WR     1 + side + 4 x beats (write continuation segment)
R       0x04  RSP    1 + 4 x total beats (up to four segments, at most 16 beats in all)
B       0x05  none   1 (up to four write responses)
ST      0x06  ST     1 + side + 4 x beats
RAW     0x07  RAW    17 (header and sixteen data slots)
LM      0x08  none   1 (link management)
======  ====  =====  =========================================================================

A segment is a run of 1 to 16 beats with the same side information. A write segment ends at WLAST, at 16 beats or when WUSER changes. A stream segment ends at TLAST, at 16 beats, when TID, TDEST or TUSER changes, or when it holds at least one beat and no further beat has been offered at ``s_axis`` (TVALID low) for ``CD_CRD_CFG.ST_FLUSH`` cycles. A beat offered while the port is closed for a power handshake or a flush does not count as offered. Side slots carry the write strobes or TKEEP of a segment whose strobes are not all ones: side slot ``j`` holds the 64-bit mask of beat ``2j`` in bits 63:0 and of beat ``2j+1`` in bits 127:64, so a segment of ``n`` beats has ``ceil(n/2)`` side slots. Side slots come before the data so that the consumer can issue each beat as it arrives.

Header fields (bit ranges in the 128-bit header slot):

===========  =========================================================================================
Message      Fields
===========  =========================================================================================
AR           id 15:8, addr 63:16, len 71:64, size 74:72, burst 76:75, lock 77, cache 81:78,
             prot 84:82, qos 88:85, region 92:89, user 100:93
AW           as AR (awuser at 100:93), then beats-1 104:101, side 105, last 106 (segment ends the
             burst), wuser 114:107
WC           beats-1 11:8, side 12, last 13, wuser 21:14
R            segments-1 9:8; segment ``i`` at ``10+24i``: id 7:0, resp 9:8, ruser 17:10,
             beats-1 21:18, last 22 (the segment ends the burst)
B            responses-1 9:8; response ``i`` at ``10+20i``: id 7:0, resp 9:8, buser 17:10
ST           tid 15:8, tdest 23:16, tuser 31:24, beats-1 35:32, side 36, last 37 (TLAST on the
             segment's last beat)
RAW          none
LM           subtype 15:8; credit release (1): rows released for RD..RAW in bytes 2 to 6;
             width change (2): width 17:16, training epoch 31:24
===========  =========================================================================================

Unused header bits are zero. A read burst of ``n`` beats returns as R segments that together carry ``n`` beats; a segment ends at RLAST, at 16 beats or when RID, RRESP or RUSER changes, and one R message packs up to four segments of different reads that are ready together.

Classes and credits
-------------------

=====  ============  ===========  =======================  ========================
Class  Carries       Consumer     Dedicated rows (reset)   Largest message (slots)
=====  ============  ===========  =======================  ========================
RD     AR            cd_axm       1                        1
WR     AW, WC        cd_axm       19                       73
RSP    R             cd_axs       17                       65
ST     ST            cd_stm       19                       73
RAW    RAW           cd_stm       5                        17
=====  ============  ===========  =======================  ========================

B and LM messages have no class and use no credits, and both go ahead of every class. B is bounded by the 64 writes outstanding at cd_axs, so the receiver's 64-entry B queue can always take it. LM messages travel only in data flits, so each is acted on exactly once.

The receive buffer holds 192 rows of 64 bytes (48 flits). Credits are counted in rows, and each header carries a cumulative row counter per class modulo 256, so a lost update is healed by the next one. Both counters start at zero when the link layer is initialised, and the receiver's first flit grants at least the dedicated allocation of every class. The sender charges exact slots: it keeps a cumulative slot count per class (modulo 1024) and starts a message only when the message's slots fit inside four times the granted rows. The receiver packs the slots of each class densely into rows, so slot ``k`` of a class lands in row ``floor(k/4)`` of that class's stream. A row is freed and granted again when its last slot has been read.

The receiver keeps one row per class for a partly read head row and lends the rest of the buffer, beyond the dedicated allocations, to busy classes, up to ``CD_CRD_ALLOC1.POOL_CAP`` rows per class. A sender sets the starved flag of a class that waits for credits, and of a class with a message waiting or under way whose credits no longer cover a largest message, so a loan can arrive while the class still sends on the credits it has. Lent credits stay with the sender, through STANDBY too. When the pool is empty and a class is starved, the receiver sets the reclaim request, and the sender answers with a credit-release LM that returns the unused surplus of its idle classes; both sides then advance their counters by the released amount. An arrival beyond a class's grant, or a B beyond 64 outstanding, is a fatal protocol error: it is logged in CD_ERR_STS.PROTO and the link is taken down.

A receiver sends a credit update at once when a class is owed a largest message's worth of rows. A receiver that gets a starved flag answers with its current ACK and credits in the next flit it sends, as the Retry section describes, and a sender that is starved with an empty replay buffer repeats its starved flag in a control flit every ``CD_CRD_CFG.POLL`` cycles. The poll is answered like any other starved flag, so a lost credit update is healed even when nothing else is sent.

Retry
-----

The transmitter numbers every data flit with an 8-bit sequence number starting at 0 after link initialisation, keeps it in the 32-flit replay buffer and frees it only when a cumulative ACK covers it. The initial ACK value is 255. The receiver accepts only the next sequence number. A duplicate is dropped and makes an ACK owed. A CRC error or a sequence gap sends one NAK carrying the cumulative ACK, and the receiver then discards data flits until the expected one arrives. On a NAK, or when the replay timer (``CD_RTX_CFG.TIMEOUT`` cycles without ACK progress while flits are outstanding) expires, the transmitter finishes the flit in progress, sends at least six idle beats and replays every unacknowledged flit in order; new flits follow the replay.

ACKs ride in every flit header. With no data to send, the receiver sends a control flit when ACKs or credits are owed: after ``CD_RTX_CFG.COALESCE`` cycles, or at once for a NAK or when incoming flits stop, so the last flit of a burst is released quickly. Eight CRC errors in a row among the flits a receiver judges (those it frames while not discarding, so a run of damaged flits back to back counts once until the replay after it), or eight replay timeouts with no ACK progress at a transmitter (``CD_RTX_CFG.RETRAIN``), request a retrain. A retrain keeps sequence numbers, replay buffers and credits and is followed by a full replay, so nothing is lost or duplicated.

Every retrain clears the receiver's error run and the transmitter's timeout run on both dies, whichever die or unit asked for it, because the replay after it starts from a known state. The same holds whenever the link leaves ACTIVE for another reason. A run therefore never spans a retrain, and eight more errors or timeouts are needed after it for the next request.

A receiver whose own error run requests a retrain stops framing at that point. The failed flit that completes the run (the eighth judged error with the reset value of ``RETRAIN``) is the last flit it frames and the last one ``CD_CRC_ERRS`` counts, and every beat that arrives after it is ignored until the retrain has ended and data resumes after SYNC. A testbench that follows the error run at the lanes can therefore count exactly the failed windows that the register counts. A retrain requested by the transmitter, by the partner or by a TRAIN write does not stop the framer early, and framing ends when the link leaves ACTIVE.

When a NAK and a new flit meet, the NAK wins: the new flit waits until the replay has been sent. An ACK and a NAK in the same header are both applied, the ACK first.

A receiver that is discarding after a CRC error until four zero-type beats still frames flits and checks their CRC fields. A flit it takes while discarding is used only if both CRC fields are good and it is a control flit. Its ACK, NAK, credits and flags are then applied as for any good flit, and it is counted in ``CD_NAKS_RX`` when it carries a NAK. Every other flit taken while discarding is dropped unused and does not count as a received flit. Outside that run the ACK, credits and flags of every flit with both CRC fields good are applied, also those of a data flit dropped as a duplicate or a gap. Without this rule, when both directions see an error within one round trip, each NAK reaches a receiver that is discarding after its own error, and both sides recover only through the replay timer. A window two beats out of step (the second half of one flit and the first half of the next) fails the second CRC check, because that field continues the first half's CRC, so the receiver needs no other test to reject it.

A receiver sends one NAK for each run of errors and arms the next when the expected flit has been accepted, when the link has retrained, or when four successive idle beats have arrived, so it sends at most one NAK per idle run. The last case matters: the Murphi model of the retry protocol found that without it a lost NAK during a width change leaves every later replay garbled with nothing to restart it. A control flit goes out at once for a NAK or for an answer to a received NAK. Everything else that is owed (an ACK, a credit update, or the answer to a received starved flag) rides in the header of the next data flit when one is on its way, and needs a control flit only when none is. A data flit is on its way while the transmitter has a message under way or waiting and its replay buffer has room. In that case a control flit is held back for up to 32 ``lclk`` cycles after the first item became owed, and only goes when no data flit has started by then. With nothing on its way a control flit goes at the next flit boundary for a starved answer or a credit update that is due, and otherwise after the coalescing time or at the first idle beat after a received flit. A direction whose packer has the next data flit ready at every flit boundary therefore sends no control flit while it is error free.

A duplicate makes an ACK owed on the coalescing timer. An ACK that arrives during a replay removes the flits it covers from the replay. If flits are left to replay, the next one still gets at least six idle beats in front of it, because a data flit that neither follows the previous one nor is new starts a replay as far as the receiver can tell. If none are left, new flits follow at once. A ``TIMEOUT`` of zero turns the replay timer off and a ``RETRAIN`` of zero turns the retrain request off. While the link is not ACTIVE no flit is sent; after a retrain the transmitter sends six idle beats and replays every unacknowledged flit.

The answer to a starved flag is bounded. Take the cycle in which the last word of a flit with a starved flag leaves the receiver's PHY receive ports. The first word of a flit that carries the answer, data or control, reaches the same die's PHY transmit ports within 64 ``lclk`` cycles at x16, 80 at x8 and 96 at x4. The bound holds while the link stays ACTIVE and the answering transmitter is out of STANDBY, and the idle beats in front of a replay or of a width switch on that direction are added to it. For example, a die that is sending R messages back to back answers its partner's starved RD flag in the header of the next R flit, typically four cycles later at x16.

FEC option
----------

With FEC on, every flit on the wire carries a Reed-Solomon code in slot 14, and the receiver corrects one symbol in each of eight codewords before it checks the CRC. The option trades one slot per flit for a link that keeps running at bit error rates where plain retry would replay most flits. With FEC off (the reset value) the wire format and every timing of the link are those of the sections above.

Mode
~~~~

Each die samples its own ``CD_LINK_CFG.FEC_EN`` at every link-layer initialisation (training from DOWN, or with the link-layer-reset flag set on either side) and sends it in bit 5 of its TRAIN_REQ payload. FEC is on for the link when either die asked for it, so both directions always use the same mode. The mode is kept through retrains that keep link-layer state and through SLEEP and the wake from it, and it changes only while neither receiver is in data mode. ``CD_LINK_STS.FEC`` reports the mode in force.

The code
~~~~~~~~

A flit carries eight interleaved codewords of a Reed-Solomon code over GF(2^8), the RS(255,253) code shortened to 32 symbols (30 data and 2 parity). The field polynomial is x^8+x^4+x^3+x^2+1 (0x11D), alpha is 2 and the generator is g(x) = (x - alpha)(x - alpha^2). The code is systematic with the parity last, as galois's ``ReedSolomon(255, 253)`` gives it for 30-symbol messages, and each codeword corrects one symbol.

Codeword ``i`` holds the wire bytes ``b`` with ``b mod 8 = i``. Wire bytes 236 to 251 (slot 14) are the parity, two bytes per codeword, and the other 30 bytes of each codeword are its data. The symbols of a codeword are its data bytes in wire order followed by its two parity bytes in wire order, and symbol ``j`` (0 to 31) is the coefficient of x^(31-j).

=========  ===================================  ==============
Codeword   Data bytes (symbols 0 to 29)         Parity bytes
=========  ===================================  ==============
0 to 3     ``i``, ``i+8``, ..., ``i+232``       ``i+240``, ``i+248``
4 to 7     ``i``, ``i+8``, ..., ``i+224``,      ``i+232``, ``i+240``
           ``i+248``
=========  ===================================  ==============

The last data symbol of codewords 4 to 7 is a byte of the second CRC field (wire bytes 252 to 255), which follows the parity on the wire. For example, a flit whose only non-zero data byte is a type byte of 0x01 has 0x05 in wire byte 240, 0xCA in wire byte 248 and zero in the other 14 parity bytes.

Both CRC fields are computed with wire bytes 236 to 251 taken as zero, and the parity is computed over the flit with its CRC fields in place, so the code protects the CRC like any other byte. The packer therefore fills 14 slots with FEC on, and slot 14 carries no message. A message that does not fit in slots 0 to 13 continues at slot 0 of the next data flit, so the receiver's parser skips slot 14 as well. Every flit is encoded, whether it is new, replayed or a control flit. The receiver checks the CRC with bytes 236 to 251 zeroed and delivers the flit with them zero.

Framing
~~~~~~~

Outside a window, a beat with a non-zero type byte starts a window of four beats, as with FEC off. With FEC on, a beat whose type byte is zero also starts a window when its bytes 1 to 7 hold at least two set bits between them. A flit whose type byte takes a bit error is therefore still framed and corrected, while an idle beat with a single bit error in bytes 1 to 7 stays an idle beat.

The receiver decodes every window. A window in which every codeword is clean or corrected goes on to the CRC check and the Retry rules. A window with a codeword that cannot be corrected is treated as a CRC error (counted in ``CD_CRC_ERRS``, NAKed, and followed by discarding). A window whose type byte is zero after correction (four idle beats whose first beat took errors) is dropped without a count or a NAK. ``CD_FEC_CORR`` counts corrected symbols and ``CD_FEC_UNCORR`` uncorrectable windows, both only in the windows that the receiver frames under the Retry rules, so they stop with ``CD_CRC_ERRS`` at the failed flit that completes the receiver's own error run and when the link leaves ACTIVE. A window dropped because its type byte is zero after correction still adds its corrected symbols to ``CD_FEC_CORR``.

The code cannot repair framing. When an idle beat takes a bit error in its type byte it starts a window of its own, and a flit that follows within three beats lands partly in that window, fails, and is replayed. At a bit error rate of 1e-5 this costs about 3 x 8 x 1e-5 = 2.4e-4 of the flits that follow idle beats. Back-to-back flits are not affected.

In both modes, a window that is still open when the receiver leaves data mode is dropped without a count or a NAK. This keeps a window opened by noise at the end of a data run (a STANDBY entry, for example) from taking the first beats of the next run.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

With FEC off the code adds no cycle on either path. With FEC on the transmitter adds one beat time (one ``lclk`` cycle at x16) and the receiver one cycle. A clean window is passed on to the CRC check as it arrives, with the syndromes computed beside it, so correction costs nothing while the link is clean. A window that needs correction, and the beats behind it up to the next idle run, take a correction path that delivers them at most eight cycles later than a clean window. Each idle run still reaches the CRC check with at least four beats (or whole, if shorter), so the NAK rearm and discard rules of Retry hold with FEC on. The 16 idle beats before a width switch also cover the longer receive latency, so the receiver still switches its lane gearbox inside that idle run.

With 14 slots per flit, a stream of 16-beat segments at x16 has a goodput ceiling of 86.2 % of the lane rate (14/16 x 64/65) against 92.3 % with FEC off. The design target with FEC on is 84 % each way on an error-free link.

Training
--------

Training runs on both dies in step, coordinated by sideband messages, and is started by writing TRAIN on either die (the partner follows when its ``AUTO_TRAIN`` bit is set, which is its reset value). TRAIN written while the link is ACTIVE starts a retrain, so a TRAIN that meets the partner's LINK_DOWN frame in flight still brings the link up. A written TRAIN is kept until the partner acknowledges our TRAIN_REQ of the current training on the sideband, the partner's TRAIN_REQ answers it, or the link is ACTIVE. A link loss that arrives while it is kept restarts training with the link-layer-reset flag, and a loss after the ACK takes the die to DOWN, because the ACK means the partner's link domain took the request. A die therefore acknowledges a training frame that it drops after a reset of its link domain only once the partner has taken its LINK_DOWN.

1. All 18 lanes are requested in P0 and the PLLs must lock.
2. Each die sends TRAIN_REQ with its link-layer-reset flag, its width limit, SPARE_EN and FEC_EN, and waits for its partner's. If either flag is set, both dies reinitialise sequence numbers, replay buffers and credits, treat the event as link loss, and take the FEC mode from the two FEC_EN bits.
3. ALIGN words are sent on all 18 lanes. Each receiver finds on which of its lanes each far physical lane arrives, which also reveals lane reversal.
4. The lane test sends the LTEST header and pattern on every lane. A receive lane passes when the header and the whole pattern arrive without error, or with FEC on with few enough errors (see Training words with FEC on).
5. The dies exchange LANE_RESULT with the good lanes in the transmitter's numbering. Each transmitter maps logical lanes onto its good lanes in increasing physical order. With ``SPARE_EN`` the two repair lanes are candidates, so up to two failed lanes keep x16; without it only physical lanes 0 to 15 are used. The width of each direction is the widest of x16, x8 and x4 that the good lanes allow and that neither die's ``CD_LINK_CFG.WIDTH`` forbids. With fewer than four good lanes training fails and restarts.
6. MARKER words on the mapped lanes let the receiver learn the logical lane of each receive lane and deskew up to four words.
7. SYNC on every active lane starts the scramblers and the flit stream, and the die reports ACTIVE.

Training must reach ACTIVE within 20,000 ``lclk`` cycles of TRAIN with skew up to four words, reversal and a dead lane. A retrain starts at step 2 with the link-layer-reset flag clear and keeps link-layer state. A training attempt that has not reached ACTIVE 32,767 ``lclk`` cycles after it entered step 1 restarts with the next epoch. Every restart, whether on the die's own time-out, on the partner's newer TRAIN_REQ or after a link loss, enters step 1 again and starts a new count.

The link-layer-reset flag is set only by a reset of the link domain (which includes leaving OFF) and by link loss (LINK_DOWN or RESET from the partner, DISABLE, or a fatal protocol error), and it is cleared when the die reaches ACTIVE. A step timeout or a map with fewer than four lanes restarts training with the flag as it was, so a failed retrain is retried as a retrain.

FEC_EN is read when the die sends TRAIN_REQ, and every TRAIN_REQ carries it, but only a TRAIN_REQ exchange with the link-layer-reset flag set on either side changes the mode. FEC is then on when either bit is set, and both dies change their mode in step 2, where no lane of either direction is in data mode. A retrain or a wake from SLEEP keeps the mode, and so does DOWN until the next training. A die's link reset clears its mode, so leaving OFF samples FEC_EN again. For example, with FEC_EN set on die A only, both dies train with FEC on. Clearing FEC_EN on die A and writing RETRAIN leaves FEC on, and it goes off only after DISABLE and TRAIN.

Leaving SLEEP repeats steps 1, 3, 6 and 7 with the saved lane maps and without TRAIN_REQ. When ALIGN has settled, each receiver checks that every receive lane that passed the last lane test has locked again. If one has not, or if MARKER and SYNC have not finished within 2,047 cycles, the die starts a retrain with the next epoch, and the partner follows its TRAIN_REQ. The retrain runs the lane test, so a lane that died during the SLEEP handshake, in SLEEP or during the wake is replaced by a repair lane or the width narrows, and sequence numbers, replay buffers and credits are kept. For example, when transmit lane 0 of die A dies in SLEEP, die B finds that the receive lane of far lane 0 has not locked after the wake and sends TRAIN_REQ with the retrain bit set. Both dies then reach ACTIVE on a repair lane within the 20,000 cycles allowed for training.

A receive lane locks after eight equal ALIGN words. A lane-test block is the LTEST header and 127 pattern words, repeated, and a lane passes after one whole block without error; the lane test ends 264 words after the first header seen on any lane. The repair lanes are used only when both dies set SPARE_EN. A die that starts training itself sends its last epoch plus one in TRAIN_REQ, and a die that answers adopts the request's epoch; while waiting for its partner's request a die takes any TRAIN_REQ and the higher epoch wins, and later only a newer epoch restarts training, so two dies never restart each other for ever. A die that takes a newer epoch while it waits sends its own TRAIN_REQ of that epoch before it goes on, because the partner may have restarted after it took our earlier request and then waits for one of the new attempt. LANE_RESULT is taken only after the die's own lane test has begun. CD_LINK_STS.REVERSED is set when the lowest aligned receive lane carries a higher far lane number than the highest one, and a logical lane without a receive lane reads 31 in CD_RX_MAP, so CD_RX_MAP0 to CD_RX_MAP2 reset to 0x3FFFFFFF, 0x3FFFFFFF and 0x000FFFFF. A receiver leaves data mode on ``phy_rx_eidle`` or when every active lane carries zero or ALIGN words, and resynchronises on the next SYNC. Lane errors are counted for an ALIGN word with a different lane number after lock, a lane-test mismatch, and a word other than MARKER after deskew and before SYNC. DISABLE sends LINK_DOWN to the partner.

Training words with FEC on
~~~~~~~~~~~~~~~~~~~~~~~~~~

With FEC on, the receiver rides over isolated bit errors in the training words, so that a link with a bit error rate of 1e-5 on every lane, where about one 32-bit word in 3,000 is wrong, trains at full width without a retrain. The mode is set in step 2, so it covers every training word from ALIGN on. With FEC off the rules above hold exactly as they are written.

============  =======================================================================================
Word          Rule with FEC on
============  =======================================================================================
ALIGN         A word that breaks a run of equal ALIGN words is skipped, and the next word continues the
              run. A second bad word in a row restarts it. A lane still locks on eight equal words.
LTEST         A lane passes after one whole block if no block since its first header has held more
              than ``CD_LINK_CFG.LT_THRESH`` bad words (header or pattern).
MARKER        The deskew check of the receiver passes with one failing cycle. A second one restarts
              the deskew. A bit error in the count field of the words from which the receiver takes
              its counts is not tolerated, and deskew starts over at the next MARKER words.
SYNC          Taken when every active lane carries a word within Hamming distance 1 of SYNC, that is
              with at most one bit wrong. The same holds for a lane that joins at a widening.
zero word     On leaving data mode, a word within Hamming distance 1 of zero counts as a zero word.
============  =======================================================================================

Distance 1 is enough because a word takes two or more bit errors with a probability of about 5e-8 at a rate of 1e-5. It is also safe, because scrambled data would have to come within one bit of SYNC, or of zero, on every active lane in the same cycle, which happens with a probability below 1e-30 per cycle even at x4. For example, when one lane takes a bit error in the first cycle of zero words at a STANDBY entry, the receiver still leaves data mode in that cycle, so no beat is built from zero words.

We accept the restart after a count field error because it is cheap and rare. At 1e-5 it hits at most one training in 800, since the counts are 8 bits on each of 16 lanes, and it costs a few tens of cycles against the 20,000 allowed for training and the 2,047 allowed for MARKER and SYNC on a wake. In the unit test (``make test TEST=cd_lan.marker_count``) deskew took 25 to 37 cycles at the receiver with the error, against 21 at the clean one.

Lane errors with FEC on follow the same rules. An ALIGN word with a different lane number after lock counts only when the word before it on that lane was one too, and a word other than MARKER after deskew and before SYNC counts only when the word before it on that lane was bad too. A lane-test mismatch counts only when it is beyond ``LT_THRESH`` in its block. A lane that has not passed at the end of the lane test counts once, as with FEC off.

Width change
~~~~~~~~~~~~

Each transmitter sets the width of its own direction. To change width it wakes any lanes it needs and sends SYNC on them, sends a width LM in a data flit, then at least 16 idle beats, then continues at the new width. The receiver switches when it accepts the LM flit. The width of every transmitted flit follows from its place in sequence order, so a replay that starts at or before the LM flit goes out at the old width, re-sends the LM and switches again after it. Each width LM carries the training epoch, and a retrain cancels a pending change.

The transmitter switches in front of the first data flit that needs the other width. At the switch it sends SYNC on every lane of the new width, so their scramblers restart from ``seed(n)``, and a lane that leaves the width carries zero words from then on. At least six idle beats follow that SYNC before the first flit. A control flit has no place in sequence order and goes at the width on the wire. Between a width LM flit and the switch that follows it the transmitter sends only idle beats, and an owed control flit or NAK waits until the switch, because the receiver changes its lane gearbox inside that idle run.

The receiver takes the new width when it accepts the LM flit and keeps counting words from its last SYNC. The count means nothing at the new width until the SYNC of the switch restarts it, but only idle beats arrive in that time. Every flit the transmitter can send next, whether new, replayed, control or NAK, waits for the switch, so each one is framed at the phase that SYNC gives. Because no word but SYNC sets the phase, a bit error in an idle word around a width change cannot leave the gearbox out of step. With FEC off an error that lands in the type byte of a beat costs a CRC error and a NAK like anywhere else. With FEC on the beat that holds it opens a window only under the Framing rules of the FEC option, and that window is corrected to an idle beat and dropped, so nothing is NAKed, replayed or retrained. A window opened in the last idle beats before the SYNC closes within the six idle beats after it. A receiver that takes the LM only after the SYNC of a widening also has the right phase, because that SYNC reaches every lane of the old width as well and restarts its count there.

For example, die B narrows its receive width from x16 to x8 with FEC on, and three cycles later one bit of the type byte of an idle word on logical lane 0 is wrong. At x16 that word was word 0 of a beat. At x8 it is word 0 or word 1, depending on the count since the last SYNC, so B builds an idle beat with one bit set in byte 0 or in byte 4. A bit in byte 0 opens a window that is corrected and dropped, and a single bit in byte 4 does not open one. The SYNC of the switch then restarts the count, and the first flit at x8 is framed from its word 0.

Sideband
--------

Each direction has a clock wire and a data wire. The bit clock is ``aclk``/4: the clock wire is low for two ``aclk`` cycles and high for two, and toggles only during a frame. Data changes while the clock is low and is sampled at its rising edge. A frame is 64 bits, most significant first, followed by at least 32 bit times of quiet (clock and data low). The receiver oversamples both wires with ``aclk``, and a quiet clock for more than eight bit times aborts a partial frame.

==========  ==============================================
Frame bits  Field
==========  ==============================================
63:58       opcode
57          sequence bit
56          zero
55:8        payload
7:0         CRC-8, x^8 + x^2 + x + 1, initial value 0, over bits 63:8 most significant first
==========  ==============================================

Every frame except ACK is acknowledged by an ACK frame carrying the same sequence bit, and the sender keeps one frame outstanding and sends it again after a timeout. A receiver accepts a frame with a good CRC, delivers it if its sequence bit is the expected one, and ACKs it either way. After its own reset the sideband first sends a RESET frame, so both ends restart their sequence bits, and the partner treats RESET as link loss. RESET uses sequence bit 0 outside the data sequence, and the first data frame after it also uses 0. Until its own RESET is acknowledged a die ignores every frame except RESET and ACK, and a die that receives RESET restarts both its sequence bits and sends any outstanding frame again, except a REG_RESP (see Registers) or a training frame, whose step the RESET ends. The retry timeout is 1,536 ``aclk`` cycles. Frames for training that arrive while the link domain is in reset are acknowledged and dropped, except while OFF holds it in reset. A training frame other than LINK_DOWN then gets no ACK, and the partner sends it again until the link domain runs and takes it, because the partner reads the ACK of its TRAIN_REQ as the request taken by our link domain (see Training). After a reset of its link domain a die sends LINK_DOWN as its next new frame, and it drops frames for training until the partner has acknowledged that LINK_DOWN and holds their ACKs until then, so a training frame that the partner sent before it had the LINK_DOWN starts no training. No training frame is sent once the training step that formed it has ended through a reset of the link domain, a received LINK_DOWN or RESET, or a restart or the end of the training. A training frame that was already sent then keeps its sequence bit and goes again as VOID (opcode 0x00), which the receiver acknowledges and drops, and which an ACK of the original frame also ends. After a reset of the link domain the LINK_DOWN follows it, so the partner takes exactly one LINK_DOWN for each reset. When several frames wait, LINK_DOWN goes first, then training, power and register messages in that order.

===========  ====  ==========================================================================
Message      Code  Payload
===========  ====  ==========================================================================
VOID         0x00  none. Replaces a sent training frame whose step has ended, acknowledged and dropped
RESET        0x01  none
ACK          0x02  5:0 opcode of the acknowledged frame
TRAIN_REQ    0x03  0 link-layer reset, 2:1 width limit, 3 SPARE_EN, 4 retrain, 5 FEC_EN, 15:8 epoch
TRAIN_ALIGN  0x04  reserved, not sent
LANE_RESULT  0x05  17:0 good lanes in the partner's transmit numbering, 18 reversed
TRAIN_DONE   0x06  reserved, not sent
LINK_DOWN    0x07  none
PWR_REQ      0x08  1:0 target state (2 SLEEP, 3 OFF)
PWR_ACCEPT   0x09  1:0 target state
PWR_DENY     0x0A  1:0 target state
PWR_ABORT    0x0B  none
WAKE         0x0C  none
REG_RD       0x0D  11:0 address
REG_WR       0x0E  11:0 address, 47:16 data
REG_RESP     0x0F  31:0 read data, 32 error
===========  ====  ==========================================================================

Power states
------------

=======  ======================================  ================================  ============================================
State    Lanes                                   Clocks                            Entry and exit
=======  ======================================  ================================  ============================================
ACTIVE   P0                                      running
STANDBY  transmit lanes P1, receive lanes on     transmit lane datapath gated      per direction, no handshake
SLEEP    P2                                      link domain gated, state kept     Q-Channel, agreed over the sideband
OFF      P3                                      link domain unpowered             as SLEEP, link layers reinitialise
=======  ======================================  ================================  ============================================

A transmitter enters STANDBY after ``CD_PWR_CFG.IDLE`` idle cycles with its replay buffer empty, nothing queued and no ACK or credit owed, when ``CD_PWR_CFG.STANDBY_EN`` is set. Its lanes go to P1, and until the PHY reports P1 it sends unscrambled zero words on them; a receiver leaves data mode when every active lane carries zero words or ``phy_rx_eidle`` rises. It wakes on any work to send: new data, a received NAK, a received duplicate, newly owed ACKs or credits. A received SYNC is not a wake cause, because two idle dies would otherwise wake each other without end. On waking it requests P0, waits for ``phy_pwr_ack``, sends SYNC on every active lane and then flits. The partner's receiver stays on throughout. A narrowed transmitter returns to x16 before it enters STANDBY.

SLEEP and OFF are entered only through the Q-Channel, and ``CD_PWR_CFG.QSTATE`` selects which. On a request (QREQn falling) the initiator closes its own request ports (AXI AR and AW, stream and raw flit inputs), waits until it has no outstanding AXI transaction, no staged data, an empty replay buffer, an empty receive buffer and idle output ports, and then sends PWR_REQ. The partner accepts only under the same conditions, which it waits for during a quarter of its own ``CD_PWR_TMR.QACCEPT`` before it denies, and its acceptance commits it: it closes its request ports and turns new work into a wake request until the initiator has entered the state or given up. After PWR_ACCEPT the initiator checks its own conditions again, enters the state and accepts the Q-Channel request. If the partner denies, or does not answer within ``CD_PWR_TMR.QACCEPT`` ``aclk`` cycles of the start of PWR_REQ on the sideband, or PWR_REQ has not started on the sideband within four times ``CD_PWR_TMR.QACCEPT`` cycles of being queued, or a replay is in progress, the initiator sends PWR_ABORT, reopens its ports and denies the request (QDENY). On exit (QREQn rising) the initiator sends WAKE, both dies relock their PLLs and retrain with the saved lane map (from OFF, a full training with reinitialised link layers). A WAKE received in SLEEP wakes the partner the same way. QACTIVE is raised for a remote wake and for local work while in SLEEP or OFF, and dropped after ``CD_PWR_TMR.QACTIVE_IDLE`` idle cycles to invite a request.

No width change starts while a handshake is open. The initiator holds its transmit width from QREQn falling and the partner from the arrival of PWR_REQ, until the handshake has ended in the state, in a deny or in an abort. A width change that is already under way is finished, its width LM acknowledged, before the die sends PWR_REQ or answers one, because the link domain does not count as quiet until then. The partner learns of the request only when PWR_REQ has arrived, so the initiator also waits until its receive direction is back at its trained width before it sends PWR_REQ. A quiet partner returns there after its own ``CD_PWR_CFG.IDLE``, and no width LM then travels either way between the start of PWR_REQ and the answer. A partner that has accepted sends no new data flit. Both dies therefore enter the state with nothing unacknowledged, and they wake at their trained widths.

A die is committed once it has sent PWR_ACCEPT (the partner, from the start of the frame on the sideband) or received the partner's PWR_ACCEPT (the initiator). A retrain asked on a die that is not yet committed, by a RETRAIN write or by the retry logic, ends the handshake. An initiator whose PWR_REQ has gone out sends PWR_ABORT, a partner that has not answered sends PWR_DENY at once, the request is denied with QDENY, and both dies retrain. The other die's retrain reaches a die as TRAIN_REQ and takes its link out of ACTIVE, so an initiator waiting for the answer aborts and a partner that has not answered denies as soon as its link leaves ACTIVE. A retrain asked on a committed die waits. The handshake then completes, and the retrain that every exit from SLEEP or OFF makes serves the waiting one. If the handshake still ends in a deny, the waiting retrain starts at that point. Either way both dies reach the same state: after a deny both are ACTIVE within 20,000 ``lclk`` cycles of QDENY rising, and after an accept both report SLEEP (or OFF) within ``CD_PWR_TMR.QACCEPT`` ``aclk`` cycles of the retrain request. CD_ERR_STS.LINK_DOWN is not set in either case.

Width policy
~~~~~~~~~~~~

With ``CD_LINK_CFG.WPOL_EN`` set, cd_pwr measures load over windows of ``CD_WPOL_CFG.WINDOW`` ``lclk`` cycles. The load of a window is the number of data beats of the busier direction, as seen locally, in percent of the beats x16 carries in the window. Every data flit sent or accepted counts four beats, replays included, except that a flit carrying a width LM is no load, whether it is sent for the first time or replayed, and when it is accepted. After a window below ``CD_WPOL_THR.X8`` percent the transmitter narrows to x8, and below ``CD_WPOL_THR.X4`` percent to x4. A narrowed transmitter widens after a window at 1.5 times a threshold or more: to x16 at 1.5 times X8, and from x4 to x8 at 1.5 times X4. A window without a data flit keeps the width. A backlog above ``CD_WPOL_THR.BACKLOG`` slots at cd_pck (every message offered plus the slots it has buffered) returns the transmitter to x16 at once, and a narrowed transmitter returns to x16 before it enters STANDBY.

An idle time of ``CD_PWR_CFG.IDLE`` cycles (at least 8) with no data queued or in flight either way, counted whether or not STANDBY is enabled, also returns the transmitter to x16. Backlog and idle time both restart the window. The width LM of that return is no load, so the window after it sees no data flit either. An idle link is therefore always at x16, so an AR that arrives on it never waits behind a narrow flit, and only traffic whose gaps stay shorter than the idle time for a whole window narrows the link. For example, with STANDBY off, ``WINDOW`` 512 and ``IDLE`` 64, a one-beat stream packet every 24 cycles (one data flit, about 17 percent) narrows an x16 link to x8 after one window, and one every 48 cycles (about 8 percent) narrows it to x4. At the reset values a 1 KiB packet is a backlog of 65 slots by itself and keeps the link at x16, and single reads separated by more than 16 idle cycles never narrow it. The width is held while a SLEEP or OFF handshake is open, as Power states describes.

Stream and raw flit rules
-------------------------

Stream packets of one TID arrive in order and whole. Beats of different TIDs may be interleaved at the input; at the output they appear in segment order, so interleaving across TIDs is free at segment granularity. On link loss the receiving cd_stm closes every packet that is open at its ``m_axis`` with one beat carrying TKEEP all zero and TLAST, with the packet's TID and TDEST, and logs CD_ERR_STS.CUT_PKT. The sending cd_stm discards the remaining beats of every packet open at the loss, accepting them with TREADY high until their TLAST, and only then forwards new packets of that TID. A packet whose sending die resets its own link domain ends with the last beat that die accepted before the reset. The partner closes it like any cut packet if it is open at its ``m_axis``, and otherwise none of it is delivered. The resetting die closes nothing at its own ``m_axis``. Raw flits arrive in order and whole; a raw flit cut by link loss is dropped whole. The beat that closes a cut stream packet has TDATA and TUSER zero. The remaining beats of a raw flit cut at ``s_flit`` are taken and dropped, and ``m_flit`` releases a flit only when all four beats have arrived. With ``ST_FLUSH`` zero a stream segment closes after one quiet cycle.

Ordering
--------

====================================================  =================================================================
Requests that meet                                    Outcome
====================================================  =================================================================
Two reads, or two writes, with the same ID            far issue order and response order are the local acceptance order
Transactions with different IDs                       order free
A read and a write to the same address, both pending  order free; a read issued after the B of a write sees that write
Two classes on one flit                               free, by weighted round robin; order within a class is kept
B and R responses                                     independent; neither waits for the other
A NAK and a new flit                                  the replay goes first
Stream and raw flits                                  independent classes, order free between them
====================================================  =================================================================

Registers
---------

All registers are 32 bits wide on APB4 at ``aclk``. Writes honour PSTRB. An access to an address not in the table completes with PSLVERR and reads zero. Counters are 32 bits, count from zero after ``arst_n`` and wrap; they are read-only.

================  =====  ====  ============  =============================================================================
Register          Addr   Type  Reset         Fields
================  =====  ====  ============  =============================================================================
CD_ID             0x000  RO    0xCD2D0110    31:16 product 0xCD2D, 15:8 major version 1, 7:4 minor version 1, 3:0 patch 0
CD_LINK_CFG       0x004  RW    0x00000224    1:0 WIDTH limit (0 x16, 1 x8, 2 x4), 2 SPARE_EN, 3 WPOL_EN, 4 XMON_EN,
                                             5 AUTO_TRAIN, 6 FEC_EN, 11:8 LT_THRESH
CD_LINK_CTRL      0x008  WO    0             0 TRAIN, 1 RETRAIN, 2 DISABLE (write 1; reads zero)
CD_LINK_STS       0x00C  RO    0             0 ACTIVE, 3:1 LSTATE, 5:4 TX_WIDTH, 7:6 RX_WIDTH, 9:8 PSTATE,
                                             10 REVERSED, 11 SB_UP, 12 FEC
CD_LANE_STS       0x010  RO    0             17:0 receive lanes that passed the lane test
CD_RX_MAP0..2     0x014  RO    see text      physical receive lane of logical lanes 0-5, 6-11, 12-15, 5 bits each
CD_PWR_CFG        0x020  RW    0x00100006    1:0 QSTATE (2 SLEEP, 3 OFF), 2 STANDBY_EN, 31:16 IDLE (lclk cycles)
CD_PWR_TMR        0x024  RW    0x40001000    15:0 QACCEPT (aclk cycles), 31:16 QACTIVE_IDLE (aclk cycles)
CD_WPOL_CFG       0x028  RW    0x00000400    15:0 WINDOW (lclk cycles)
CD_CRD_ALLOC0     0x02C  RW    0x13111301    dedicated rows: 7:0 RD, 15:8 WR, 23:16 RSP, 31:24 ST
CD_CRD_ALLOC1     0x030  RW    0x00006005    7:0 RAW dedicated rows, 15:8 POOL_CAP
CD_WRR            0x034  RW    0x00044444    weights, 4 bits each: RD, WR, RSP, ST, RAW
CD_RTX_CFG        0x038  RW    0x08080100    15:0 TIMEOUT, 23:16 COALESCE, 31:24 RETRAIN (lclk cycles, count)
CD_CRD_CFG        0x03C  RW    0x00200200    15:0 POLL, 23:16 ST_FLUSH (lclk cycles)
CD_ERR_STS        0x040  W1C   0             0 CRC, 1 RETRAIN, 2 LINK_DOWN, 3 PROTO, 4 SB, 5 CUT_PKT, 6 SLVERR, 7 LANE
CD_IRQ_EN         0x044  RW    0             same bits as CD_ERR_STS
CD_ERR_LOG        0x048  RO    0             7:0 bit number of the first error logged since CD_ERR_STS was last clear
CD_RMT_CTRL       0x04C  RW    0             11:0 remote address, 16 WRITE, 30 ERR (RO), 31 GO/BUSY
CD_RMT_WDATA      0x050  RW    0             remote write data
CD_RMT_RDATA      0x054  RO    0             remote read data
CD_WPOL_THR       0x058  RW    0x00100C1E    6:0 X8 percent, 14:8 X4 percent, 23:16 BACKLOG (slots)
CD_TX_MSG0..4     0x100  RO    0             messages per class, RD to RAW, at 0x100 + 4c, counted when packed into a
                                             data flit, so a message that link loss drops before its flit is sent whole
                                             still counts
CD_RX_MSG0..4     0x120  RO    0             messages received per class
CD_TX_FLITS       0x140  RO    0             data flits sent whole, replays included
CD_RX_FLITS       0x144  RO    0             data flits accepted
CD_CRC_ERRS       0x148  RO    0             framed flits with a CRC error, discarding or not
CD_NAKS_TX        0x14C  RO    0             NAKs sent
CD_NAKS_RX        0x150  RO    0             NAKs received
CD_REPLAYS        0x154  RO    0             replays started
CD_RETRAINS       0x158  RO    0             retrains of this die, requested by either die
CD_TIMEOUTS       0x15C  RO    0             replay timeouts
CD_RES0..3        0x160  RO    0             aclk cycles in ACTIVE, STANDBY, SLEEP, OFF
CD_LANE_ERR0..17  0x180  RO    0             errors per physical receive lane, at 0x180 + 4l
CD_WAKE_LAST      0x200  RO    0             lclk cycles of the last STANDBY wake beyond the PHY wake time
CD_WAKE_MAX       0x204  RO    0             largest such figure
CD_WAKES          0x208  RO    0             STANDBY wakes
CD_FEC_CORR       0x20C  RO    0             symbols corrected by the FEC decoder
CD_FEC_UNCORR     0x210  RO    0             windows the FEC decoder could not correct
================  =====  ====  ============  =============================================================================

Configuration fields other than CD_LINK_CTRL are sampled by the link domain when written, and must be changed only while the link is DOWN, except CD_LINK_CFG.WPOL_EN, CD_WPOL_CFG, CD_WPOL_THR, CD_PWR_CFG, CD_PWR_TMR and CD_IRQ_EN, which may be changed at any time. A remote access writes CD_RMT_CTRL with GO set. GO reads as BUSY until the partner's REG_RESP arrives. If the partner's RESET arrives after it acknowledged the request, the access ends with ERR set. Before that, the request is sent again. A die that receives RESET drops every REG_RD and REG_WR it has received and not yet carried out, and every REG_RESP it has not yet had acknowledged, including an outstanding REG_RESP frame. A REG_RESP is therefore never delivered to a die that was reset after it sent the request. A remote access to an address the partner rejects sets ERR. Writes to CD_RMT_CTRL and CD_RMT_WDATA are ignored while BUSY, and a remote write returns zero data.

FEC_EN asks for the FEC option at the next link-layer initialisation, and CD_LINK_STS.FEC shows the mode in force (see Training). With FEC on, a lane passes the lane test with at most LT_THRESH bad words in one lane-test block. With FEC off LT_THRESH is ignored and a lane passes only without error. CD_FEC_CORR adds the symbols corrected in each window, and CD_FEC_UNCORR counts each window with a codeword that could not be corrected. Both stay at zero with FEC off.

An unmapped or unaligned address completes with PSLVERR, and a write to a read-only register is ignored without error. Every write to CD_LINK_CTRL with PSTRB[0] set loads DISABLE from bit 2, so writing TRAIN also clears DISABLE. DISABLE written while the link domain is in OFF has no effect, and the wake trains the link. CD_ERR_STS.LINK_DOWN is set when the link leaves ACTIVE other than for a retrain or SLEEP, or when the link domain enters reset from ACTIVE, and CD_ERR_LOG takes the lowest bit among errors that arrive together. Counters keep their values through a reset of the link domain alone, and a counter read takes about five extra ``aclk`` cycles because it crosses into the link domain.
