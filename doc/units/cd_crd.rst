cd_crd credit counters
======================

cd_crd keeps the credit state of both directions of the link. As a sender it turns the cumulative row grants received in flit headers into the slots that cd_pck may still use per class. As a receiver it produces the cumulative row grant that goes into every transmitted header, re-grants rows freed by cd_upk, lends rows from a shared pool to starved classes and takes released rows back. Every counter is cleared by ``trn_link_init``.

Sender side
-----------

For each class we keep the last received grant (8 bits, rows), the cumulative slots used (10 bits) and the available slots (10 bits). A header with a good CRC (``rtx_crd_hdr_valid``) updates the grant, and the difference from the old value, modulo 256, is added to the available count as four slots per row. A charge from cd_pck (``pck_crd_use_*``) is added to the used count and taken from the available count in the same cycle. The available count is a register, so ``crd_pck_avail`` is a flop output and always equals four times the grant minus the used slots, modulo 1024.

cd_pck decides in each cycle which classes may start a message in the next one, so we also give it ``crd_pck_avail_next``, the available count of the next cycle before this cycle's charge (new grant added, released rows taken off). cd_pck subtracts its own charge where it needs to.

``crd_rtx_starved`` passes on cd_pck's registered starved flags, so every header we send carries them.

When a received header has the reclaim bit set, we look at every class that is not starved and whose source holds nothing for cd_pck (``pck_crd_busy`` low, which covers the cycles between two messages of a stream), and return the rows of its available credit beyond its dedicated allocation (``cfg_crd_alloc``, used here as our estimate of the partner's allocation). The rows are charged to the used count at once and the credit-release LM is offered on ``crd_pck_lm_*``. A class that releases is left with exactly its allocation plus its part row, and ``crd_pck_avail_next`` takes that value directly rather than subtracting the release. The compare uses a copy of ``cfg_crd_alloc`` registered in cd_crd, because it lies on the path to cd_pck. Only one LM is outstanding, and none is sent when there is nothing to return.

Receiver side
-------------

Per class we keep the cumulative grant (``crd_rtx_credits``, also ``crd_upk_limit``), the grant last sent, and the rows lent from the pool. ``trn_link_init`` sets the grant to the dedicated allocation and the pool to 192 rows minus one head row per class minus the dedicated allocations.

======================  ======================================================================
Event                   Action
======================  ======================================================================
``upk_crd_row_free``    grant + 1 for that class
Starved flag received   a lending request is recorded for that class
Lending request         the lowest class with a request and room under ``cfg_pool_cap`` gets
                        min(pool, cap - lent) rows at once: grant, lent + n, pool - n
Credit-release LM       for each class, t = min(released, lent) goes back to the pool and the
                        rest, which came out of the dedicated allocation, is granted again
======================  ======================================================================

The sender counts released rows as used, but they never arrive, so its later slots land that many rows further on in the row numbering of cd_upk's parser. We therefore keep the rows released per class since initialisation and give cd_upk the grant less that count as its limit (``crd_upk_limit``). For example, with a grant of 60 rows and 5 rows released, the parser accepts arrivals up to 55 rows started. The subtraction is done per class. Done on the whole 40-bit vector, a class whose released count had wrapped past its grant (both are modulo 256) would borrow one row from the class above it, and that class's parser would then drop an arrival the sender was entitled to.

``crd_rtx_reclaim`` is set while the pool is empty and a lending request is waiting. It drops when a release refills the pool and the waiting class has been served.

Owed updates and polling
------------------------

Every header we send carries the current grant, so owed rows normally leave with the next data flit. ``crd_rtx_owed`` asks cd_rtx for a control flit at the next flit boundary. It is raised when rows have been owed for ``cfg_ack_coalesce`` cycles (``CD_RTX_CFG.COALESCE``, 8 by default) with no header sent, and at once when a class is owed at least one largest message in rows (RD 1, WR 19, RSP 17, ST 19, RAW 5), when a received header carried a starved flag, or when a wait timer has reached ``cfg_crd_poll``. Every header restarts the coalescing count, so a run of freed rows on an otherwise idle return link costs one control flit per coalescing window rather than one per row. For example, a consumer that frees a row every cycle on an idle return link gets a control flit roughly every dozen cycles, each carrying the rows freed since the last one. The wait timer runs while any row is owed or one of our own classes is starved, and restarts with every header we send. This gives the poll rule for a starved sender. cd_rtx sends the control flit only when no data flit is coming. While a source has a message under way it waits for that message's data flit, for at most 32 cycles, large updates included. We poll whatever the state of the replay buffer, because cd_crd does not see it, and a header sent in a data flit restarts the timer anyway. A ``cfg_crd_poll`` of zero turns the timer off. ``crd_pwr_idle`` is high when nothing is owed, no answer or poll is due and no LM is waiting. Owed rows keep our transmitter out of STANDBY, and the coalescing count bounds that to a few cycles after the last row is freed.

To know which grant has gone out we need ``rtx_crd_hdr_sent``, a pulse from cd_rtx in the cycle it samples ``crd_rtx_credits`` for a transmitted header (data or control flit). The grant of that cycle is then recorded as sent and the starved answer and the timer are cleared.

Limits
------

The dedicated allocation plus ``cfg_pool_cap`` must stay below 256 rows per class, so that a grant never runs more than 255 rows ahead and the sender's available count stays below 1,024 slots. Configuration is sampled at ``trn_link_init`` and must not change while the link is up.

The checker ``cd_crd_chk.sv`` asserts the sender identity (available equals four times the grant minus used), that no charge exceeds the available credit, that lent rows stay under the cap, that pool rows plus lent rows stay constant after initialisation, and the LM handshake and format. It also asserts the parser limit per class: ``crd_upk_limit`` always equals the dedicated allocation taken at ``trn_link_init``, plus every row freed since then, plus the rows on loan, modulo 256. So the parser admits exactly the rows the buffer has room for, and a release that returns lent rows moves the limit back with the loan. The checker runs in the cd_pck unit testbench, where a second instance acts as the far receiver, and in every top-level test.
