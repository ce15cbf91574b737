cd_axs: AXI4 subordinate
========================

cd_axs takes AXI4 reads and writes on ``s_axi`` and turns them into AR, AW and WC messages for cd_pck. It returns R and B in per-ID order from the RSP messages and B responses that cd_upk delivers. While the link is down it answers every request itself with SLVERR.

The unit is split into a read half (``cd_axs_rd``), a write half (``cd_axs_wr``) with its write staging (``cd_axs_wstage``, built on the shared segment staging ``cd_seg_stage``), and one tag allocator with per-ID lists (``cd_axs_idlist``) used by both halves.

Read path
---------

An AR is accepted when a read tag is free and fewer than 128 reads are outstanding at the port. The tag records ID and length, and the request is appended to the list of its ID. The AR header is written into a two-entry queue in the cycle of acceptance and offered on ``axs_pck_rd`` in the next cycle, so the AR-to-message latency is one cycle. The message carries the original ARID, and the far side keeps per-ID order.

R messages are unpacked beat by beat. cd_upk hands over the R header slot on ``upk_axs_rsp_hdr`` beside the first data beat (``upk_axs_rsp_first``), so a message of four beats takes four cycles on the port. The first beat takes its segment descriptor straight from the header, and the up to four descriptors are held for the beats that follow. Each data beat goes to a two-entry R queue with the RID, RRESP and RUSER of its segment. RLAST is set on the last beat of a segment whose last bit is set. Every beat pushed into the R queue is replayed against the read table: one cycle later it looks up the head tag of its ID, and the cycle after that the beat is counted against that tag. At RLAST the head is popped and the tag freed.

The beats-returned count of each tag sits in a 128 x 8 RAM and is updated by a read-modify-write: the count is read in the cycle the head tag is known, and the incremented value is written back the cycle after. A read in the cycle of a write to the same tag returns the old word, so the last write is kept in a register and forwarded when the tags match (two beats of one burst in consecutive cycles always hit this case). A new tag is not written at its push, because the write port is taken by the counts. Instead a flag per tag is set at the push and cleared by the first count, and while it is set the RAM word reads as zero. No table is ever searched, because the head of an ID list is always the oldest read of that ID.

Write path
----------

An AW is accepted when a write tag is free, fewer than 64 writes are outstanding at the port and the 16-entry AW queue has room. W beats are accepted independently, so write data may run ahead of its AW. Each W beat is written into the 64 x 512 staging RAM and added to the open segment, which closes at WLAST, at 16 beats, or when WUSER changes. The strobes of the open segment are gathered in a 512-bit row and written into a side RAM of eight segment slots with two rows each, so the side slots of a closed segment are ready as two RAM rows.

The stager takes a closed segment, and for the first segment of a burst also the head of the AW queue, forms the AW or WC header and hands it to the shared message builder (``cd_msg_build``, see the microarchitecture's Message builder section). The builder packs header, side slots (only when some strobe is not all ones) and data densely into beats and offers the first beat of the next message beside a last beat, so a 1 KiB burst without side slots leaves as 16 beats of four slots and one of one. The builder's beat queue is kept in slot RAMs, and a beat is offered two cycles after the builder writes it. A burst that is not closed by its first segment continues as WC messages.

B responses from cd_upk go to a two-entry B queue and pop the head of their ID list one cycle later. B never waits for R.

Outstanding limits
------------------

A tag is freed when its RLAST beat or its B enters the output queue, not when the manager takes it. With RREADY or BREADY held low the two queue entries would then hold two responses whose tags are free again, and the port would take 130 reads or 66 writes. The limits are therefore kept by a second count per direction that follows the port itself. A read is outstanding from its AR handshake to its RLAST handshake, and a write from its AW handshake to its B handshake.

The count is held as the number of free slots (``rd_room`` from 128, ``wr_room`` from 64). It goes down at an address handshake and up at a completing response handshake, and is unchanged when both happen in one cycle. A registered flag (``rd_room_any``, ``wr_room_any``) says that a slot is left and is computed from the count and the two handshakes of the same cycle, so ARREADY and AWREADY only see a flop. For example, with RREADY low and 127 reads outstanding, an AR handshake clears ``rd_room_any`` and ARREADY is low in the next cycle.

The tags are still needed for the lists and can briefly be the tighter limit. A tag can be handed out again three cycles after its response enters the queue. The slot comes back in the cycle after the handshake, which is two cycles after the response enters the queue at the earliest, so with the response taken at once the tag follows the slot by one cycle. In the error-mode drain both counts go on as normal, because every drained read ends with RLAST and every drained write with one B. Nothing resets them at a link loss. Error mode ends only once no tag is busy and both output queues are empty, so by then every transaction open at the loss has had its last response taken and both counts are back at 128 and 64. The checker asserts this at the end of every error mode.

Tag lists
---------

``cd_axs_idlist`` hands out the lowest tag that is not busy and keeps the outstanding tags of each ID in a linked list. A freed tag can be handed out again from the cycle after its pop. The head and the tail of every ID sit in 256-word RAMs behind ``cd_ram_1r1w``, and the next pointer and a has-next bit per tag sit in flops. Because a RAM read is registered, every operation finishes in the cycle after its request:

* A push writes its tag as the new tail and reads the old tail in the same cycle, and the RAM returns the word before the write. The next cycle links the old tail to the new tag, or makes the new tag the head when the list was empty.
* A lookup reads the head of its ID, and the tag is ready the next cycle. A pop is a lookup that also moves the head to the next pointer, or empties the list when the tag has no next, and frees the tag.

A push into an empty list and a pop of another ID can both set a head in the same cycle, so there are two head RAMs, one written by pushes and one by pops, with a flag per ID that says which of them holds the head. A read misses a head written in its own cycle, so the last write of each head RAM is kept in a register and forwarded when its ID matches. When the last tag of an ID is popped in the cycle in which a push of the same ID is linked, the push makes its tag the head of an empty list instead.

A pop frees its tag one cycle after its request, so both drain engines wait until no pop is in flight (``idl_settled``) before they pick a tag. The ID and ARLEN of each read, and the ID of each write, sit in small RAMs that only the drain engines read, so the read drain takes two more cycles per burst to fetch them. The read drain fetches the beats-returned count of the tag through the same forwarding as the count updates.

Every RAM behind ``cd_ram_1r1w`` gives its read data for the cycle after the read only, so no reader here keeps using a read word in a later cycle.

=================  ==============  ====================================================
RAM or table       Size            Contents
=================  ==============  ====================================================
write staging      64 x 512        W data beats, in arrival order
side RAM           16 x 512        strobes, eight segment slots of two rows
read table         128 x 16 RAM    ID and ARLEN
beats returned     128 x 8 RAM     read-modify-write, last write forwarded
write table        64 x 8 RAM      ID
waiting for WLAST  64 x 6          queue of tags in AW order, in flops
per-ID lists       256 x 7 RAMs    tail, head set by a push, head set by a pop
per-tag links      128 or 64       next pointer and has-next bit, in flops
=================  ==============  ====================================================

Link loss
---------

The unit enters error mode when ``trn_link_lost`` is high, which cd_trn raises from reset or a link loss until ACTIVE and for the link-layer reset of a training the partner started. Error mode is also the reset state. A retrain or SLEEP keeps link-layer state and the messages in flight, so it only pauses the unit: cd_pck takes nothing until the link is up again. In error mode nothing is offered to cd_pck, everything from cd_upk is taken and dropped, the staging is cleared and a partly sent message is abandoned (``valid`` drops before ``last``). New ARs and AWs are still accepted and take tags, and write data is taken and dropped.

Two small engines complete the outstanding transactions. For reads, the lowest busy tag names an ID, and the oldest read of that ID gets its remaining beats with SLVERR and RLAST on the last. For writes, a write is complete once its WLAST has been accepted, and each complete write gets one B with SLVERR. AWs and WLASTs are counted at the ports. An AW whose WLAST has not yet been accepted puts its tag into a 64-entry queue, and each accepted WLAST marks the oldest tag in that queue complete. An AW that arrives after its WLAST (the WLAST count is ahead), or in the same cycle as it with no older write waiting, is complete at once. For example, with two AWs waiting and the WLAST count one behind, the next WLAST completes the older of the two. B for an ID always pops the oldest write of that ID, which is also complete, because write data arrives in AW order.

Error mode ends only when the link is up, no tag is busy, and as many WLASTs as AWs have been accepted with no burst half-way. While the link is up but error mode lasts, ARREADY stays low, and AWREADY and WREADY are high only for the AWs and the write data that are needed to balance the two counts. Those late AWs get SLVERR as well, because their data was dropped.

Rules decided here
------------------

These points are visible at the ports and are not fixed by the interface specification.

* A request accepted in error mode gets SLVERR even if the link comes up before it completes. The window lasts until every transaction open at the loss has completed.
* Under ``pwr_port_block`` the unit still accepts write beats of an AW that it has accepted and the rest of a burst that has started, so a blocked port can drain.
* Write data may run ahead of its AW by at most 128 bursts, beyond which WREADY is low.
* ``axs_reg_slverr`` pulses once for each B and once for each read burst (at its RLAST) that the unit completes with SLVERR.
* On link loss a source abandons a partly sent message, so cd_pck must drop a partial message of its own when the link goes down.
* Every ready on ``s_axi`` is low while ``lrst_n`` is low.
* Every R and B field except RDATA is zero while its valid is low, and so are the count, last and length of ``axs_pck_wr``. The queues behind them have no reset on their words, and the zeroing makes these outputs known from reset on.

Verification
------------

The unit is tested in the loopback testbench ``dv/unit/cd_axs`` against cd_axm, with a store-and-forward link model between them and a memory model on ``m_axi``. cd_stm is looped back to itself through the same link model. The main case, ``loopback``, uses every burst type, lengths up to 256 beats, every size, unaligned INCR bursts, sparse strobes, WUSER changes inside bursts, write data ahead of its AW and random stalls on every ready. Read data is checked against a reference memory in the testbench that is updated from the write responses. Link losses are injected under traffic and every response is checked against the rule above. Two phases hold RREADY low while writes complete and BREADY low while reads complete, which also fills the read and the write table. The second phase keeps issuing traffic until the write table has filled at least once, because with few writes in the random mix the reads can finish first. The R link channel of the testbench delivers the R header beside the first data beat, as cd_upk does. A reset in mid-traffic is followed by an AR and an AW in the first cycle a manager may drive them. The rows with ``+RAM_SCRAMBLE`` run the same case with every RAM model loading noise into its read register in each cycle without a read. The bound checker ``cd_axs_chk.sv`` asserts the handshake rules, the one-cycle AR latency, the closed ports in reset and while blocked, the outstanding limits (ARREADY low at 128 reads and AWREADY low at 64 writes, counted at the port), that no transaction is open at the port when error mode ends, that the internal queues never overflow, and that every pop takes a busy tag of its own ID from a list that holds it.

The other cases are shorter.

================  ========================================================================================
Case              What it checks
================  ========================================================================================
``idlist``        ``cd_axs_idlist`` alone, with 16 tags and eight IDs, against a queue per ID under random
                  pushes, lookups and pops, failing unless both head forwards and the last-tag race occur
``xmon``          cd_axm's exclusive monitor alone against a reservation model that walks every beat
``loss_full``     writes of distinct IDs fill the write table while their B responses are held, and
                  exactly 64 AWs must be taken. Then the link drops, so the drain engine must pick every
                  busy tag itself, the highest one included, and at least 62 SLVERR responses must
                  follow
``loss_limits``   140 single-beat reads and 72 writes of distinct IDs with RREADY and BREADY low, of which
                  exactly 128 and 64 must be taken. The link then drops with both limits full, the
                  responses are released and the link comes back. Once error mode has ended the same
                  fill must again take exactly 128 reads and 64 writes
``stream``        60 stream packets and 40 raw flits through cd_stm alone, which must all arrive within a
                  drain limit of 20,000 cycles, so a stuck path fails on that limit and not on the wall clock
================  ========================================================================================
