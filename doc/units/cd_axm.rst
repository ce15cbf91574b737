cd_axm: AXI4 manager
====================

cd_axm sits on the far die and replays the requests of cd_axs on ``m_axi``. It issues one AR for every AR message, an AW as soon as an AW message header arrives and one W beat for every data beat. R data is staged and packed into R messages, and B responses are packed up to four per B slot.

The unit has five parts: AR issue (``cd_axm_rd``), AW and W issue (``cd_axm_wr``), R staging and the R message builder (``cd_axm_rstage``, built on the shared segment staging ``cd_seg_stage``), B packing (``cd_axm_b``), and the exclusive monitor (``cd_axm_xmon``).

Requests
--------

Each request goes through a two-entry queue to its channel, so a stalled manager port never holds a message half-read. All AR and AW fields are copied from the header, including lock, cache, prot, QoS, region and user. The queue words have no reset, so every AR, AW and W field except WDATA is zero while its valid is low, which keeps these outputs known from reset on. W strobes come from the side slots of the segment, or are all ones when the header's side bit is clear. WLAST is set on the last beat of the segment whose last bit is set, and WUSER comes from the segment header.

Read responses
--------------

R beats are written into the 64 x 512 read staging RAM and cut into segments at RLAST, at 16 beats, or when RID, RRESP or RUSER changes. Closed segments wait in an eight-entry queue whose first four entries are visible. The stager takes as many of the first four as fit in 16 beats, writes one R header for them, and the shared message builder (``cd_msg_build``) reads their data in one run, because segments sit in the RAM in arrival order. Four 64-byte segments leave as beats of 4, 4, 4, 4 and 1 slots, and the last of them goes to cd_pck beside the first beat of the next R message. When the builder has four or fewer beats left for cd_pck (``bld_low``), the stager starts with whatever is queued. That is early enough for the new message's first beat to go to cd_pck beside the last beat of the message ahead, so a run of R messages reaches cd_pck with no empty cycle. While more beats are left, it waits until four segments, 16 beats or a segment that does not fit are ready, because one 64-byte segment under its own header costs five slots, against 17 slots for four. RREADY is low while the staging RAM or the segment queue is full, so a response is never dropped.

=================  ==========  ===============================================
Queue or RAM       Size        Contents
=================  ==========  ===============================================
read staging       64 x 512    R data beats, in arrival order
segment queue      8           start, beats, RID, RRESP, RUSER, last
B accumulator      4           BID, BRESP, BUSER
=================  ==========  ===============================================

Write responses
---------------

B responses collect in a four-entry accumulator. Whenever the B slot register is free, the accumulator moves into it as one slot, so a lone response goes out at once and up to four travel together when the packer is busy. BREADY is low while the accumulator is full.

Exclusive monitor
-----------------

With ``cfg_xmon_en`` low, AxLOCK and the responses pass through unchanged. With it high, the unit answers exclusive accesses itself, for far fabrics that have no monitor of their own.

An exclusive read waits until no other read is outstanding, is issued as a normal read, and records a reservation. Later reads wait until its RLAST, so every R beat in between belongs to it, and OKAY is returned as EXOKAY. An exclusive write waits until no other write is outstanding. It passes when a live reservation of its ID covers its whole range. A passing write is issued as a normal write, later writes wait for its B, and OKAY is returned as EXOKAY. A failing write is never issued, its data is dropped, and a local B with OKAY and BUSER zero is queued.

A reservation holds the ID, the 4 KiB page and the range of 64-byte lines that the read's bytes fall in. The first line is that of the start address and the last that of the last byte of the last beat, counted from the size-aligned start, so an unaligned INCR burst does not reach one line too far. A WRAP burst covers its whole wrap window.

The table has eight entries, one per ID. A new exclusive read of an ID replaces that ID's own reservation, a new ID takes a free entry, and only when all eight entries are live is the oldest one replaced. Age is kept as an 8 x 8 matrix of older-than bits, and the entry just written becomes the youngest. Every write that is issued clears the reservations whose lines it overlaps, its own included. When a reservation and a write come in the same cycle, the reservation is made first and the write clears only the older entries.

A retrain keeps the reservations, because no request or response is lost. Link loss puts the unit into flush, which clears every reservation, and so does a clear ``cfg_xmon_en``. An exclusive access still open at the loss is completed with SLVERR by cd_axs, and an exclusive write after the loss fails with OKAY unless a new exclusive read of its ID has made a reservation since.

Link loss
---------

On link loss (``trn_link_lost``) the unit enters flush, which is also its reset state. A retrain is not a loss and only pauses the messages. In flush every message from cd_upk is taken and dropped, the staging and the B accumulator are cleared, and a partly sent R message is abandoned. A write burst whose AW has been issued is finished with zero-strobe W beats and WLAST on its last beat. R and B responses of everything already issued are taken and dropped. Flush ends when the link is up and no read or write is outstanding, so a response of the old link session can never reach the new one.

Rules decided here
------------------

* The reservation granule is the 64-byte line, and a reservation never spans two pages.
* Exclusive accesses are serialised as described above, which costs throughput only while exclusives are in use.
* A failed exclusive write returns OKAY with BUSER zero.
* RREADY and BREADY are low while ``lrst_n`` is low.

Verification
------------

The unit is tested in the loopback testbench ``dv/unit/cd_axs`` behind cd_axs, with a memory model on ``m_axi`` that interleaves R beats of different IDs and stalls every channel at random. The memory model checks that every AR and AW field arrives unchanged, that WLAST falls on the last beat of every burst and that no exclusive reaches it while the monitor is on. A directed sequence covers exclusive pass, fail after a pass, fail after another write and fail for another ID, then nine IDs with reservations (the first one's write fails), an ID that renews its reservation while eight are live (the others still pass), and a link loss between an exclusive read and its write (the write fails, and passes after a new read). The monitor with the earlier round-robin replacement fails both this sequence and the case below. The case ``cd_axs.xmon`` drives ``cd_axm_xmon`` alone with random reservations, writes and clears on twelve IDs, and compares the pass decision in every cycle with a model that walks every beat of each burst to find its lines and keeps the reservations in age order. It fails unless a reservation was reused by its ID, the oldest was replaced, the table was cleared, and writes both passed and failed. The bound checker ``cd_axm_chk.sv`` asserts the handshake rules, the message framing and the counter ranges.
