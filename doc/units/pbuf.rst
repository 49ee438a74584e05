pbuf
====

``lud_pbuf`` is the 64 KiB packet buffer between the link layer and ``dma``. It holds 16 banks of
``lud_ram_1p`` 256 x 128, which map to the ASAP7 fakeram 256 x 128. A page is 256 bytes with one 16-byte word
in each bank, so page *p* is row *p* of every bank and there are 256 pages. A packet holds up to five pages,
named by its first page (the handle), and its page list is kept in a table. The per-packet tables sit in
``lud_ram_1r1w`` wrappers with one read port each, and only per-endpoint and per-port state is held in flops.

Word *w* of a packet that starts at bank *s* is stored in bank (*s* + *w*) mod 16 of page number
(*s* + *w*) / 16 of its page list. Packets written by ``dma`` always start at bank 0. Packets written by
``lrx`` continue the bank sequence of the previous DPP, because the link write port cannot stall and must
never meet a bank that still holds a staged word of the packet before.

Bank rotation
-------------

Four ports share the banks: DMA write (port 0), DMA read (port 1), link write (port 2) and link read
(port 3). In every cycle port *p* owns bank (*slot* + 4 *p*) mod 16, where *slot* counts cycles modulo 16, so
each bank has at most one user per cycle and each port visits every bank once in 16 cycles. The banks, the
slot counter and the read multiplexers are placed in ``lud_pbuf_banks``.

Each port has a staging buffer of 16 words indexed by bank. A write port places an accepted word in the entry
of its bank and writes it to the RAM when it owns that bank. A word whose bank is owned in the cycle it
arrives goes straight to the RAM. A read port reads, for the bank it owns, the one word of the next 16 that
lives in that bank, and delivers words in order from its entries. Read data returns one cycle after the read.
Each port therefore moves 16 bytes per cycle whatever the gaps on its other side, and a stream waits at most
16 cycles for its first word once the port has started it.

Allocation
----------

Free pages are held in two places: a stock of up to 16 pages in flops, from which pages are taken, and a pool
of freed packets in a ``lud_ram_1r1w`` of 256 entries, each entry a whole page list. One page is taken from
the stock per cycle, with the link write port ahead of the DMA write port, which then waits a cycle. A write
port takes the first page of a packet when it opens and one more each time the packet crosses into a new
page, and adds each page to its own page list.

After reset and after a flush the stock holds pages 0 to 15, and the pages above are fed into the stock in
order, up to five per cycle, before the pool is used. The stock reads one pool entry whenever it has room
for a whole packet after the pages already arriving, so it holds at least five pages while the pool is not
empty. A freed packet whose pages fit goes straight into the stock when the pool is empty, so every page
counted as free can be taken at once. ``free_count`` counts the pages of the stock, the pool and the pages
not yet fed.

A packet is freed whole. Its handle is queued in a 16-entry free queue (up to four per cycle). One packet
per cycle leaves the queue, reads its page list and enters the stock or the pool, and its pages count as
free from the next cycle. The list of an OUT packet is read from the table that the link write port writes
and the list of an IN packet from the table that the DMA write port writes. A lookup of the link read port
or the OUT drain has priority on these tables, and the free queue then waits a cycle. Packets are freed at
these points:

* OUT: when ``dma`` has read the last word, or when ``prot`` drops it (``out_drop``).
* IN: when the host has acknowledged it (``in_ack``) or ``prot`` has flushed it (``in_flush``), and ``ltx``
  holds no Tx Header Buffer entry for it, whichever comes last. ``thb_take`` and ``thb_release`` are counted
  per packet, so a packet sent twice is held until both entries are released.

Receive reserve and quotas
--------------------------

The link write port takes pages without asking. ``lw.avail`` is high while at least 5 pages are free (a
1,024-byte DPP that starts at any bank needs up to 5). The reserve, ``RESERVE_PAGES`` = 40, gives 5 pages to
each of the 8 slots for received DPPs. The ``lw`` port rule holds the received DPPs to two, so the reserve is
never the limit while that rule is kept. ``dma`` may open a packet only if the free pages left after it still
cover the reserve not already held by received DPPs, plus every page that the OUT endpoints may still commit
out of the reserve (their quota minus their use). A commit therefore never leaves ``lrx`` without pages.
The admission compares against a register that holds the previous cycle's free count less the page popped
in that cycle. Pages freed in a cycle are therefore counted for admission one cycle later, and the register
is never above the free count.

Quotas come from ``ep_cfg.quota_pages``, index 16 + *n* for IN endpoint *n* and *n* for OUT. An IN packet
counts its pages against the quota from open to free, an OUT packet from commit to free. The sum of the OUT
quotas must not exceed 256 - 40 - 4 = 212 pages, which leaves the reserve and one 4-page IN packet, because
otherwise no IN packet can ever be admitted. ``csr`` refuses an EP_CFG write that breaks this bound. IN quotas
may add up to more, and ``dma`` then waits for space. The OUT quotas are registered in ``pbuf``, so a new
QUOTA is seen in ``out_space`` and in the admission of ``dma`` one cycle after the EP_CFG register changes.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - ``in_ready[n]``
     - ``in_next`` for endpoint *n* would return a packet now. Low from the first word with ``wr_error``
       of the endpoint until its next ``in_flush``.
   * - ``in_next_last``
     - The packet that ``in_next`` returns for ``in_next_ep`` has no other packet of that endpoint queued or
       opened by ``dma`` behind it.
   * - ``in_space[n]``
     - Free IN quota in pages divided by 4, at most 16.
   * - ``in_empty[n]``
     - No IN packet of endpoint *n* is held, sent or not.
   * - ``out_avail[n]``
     - At least one committed OUT packet is queued.
   * - ``out_space[n]``
     - Free OUT quota in pages divided by 5, at most 16 (whole 1,024-byte DPPs at any start bank).
   * - ``ep0_setup``
     - The packet at the head of the EP0 OUT queue is a setup packet.
   * - ``out_discarding``
     - A discard of a CLEAR_HALT is running.
   * - ``idle``
     - Every page is free and no port is busy.

IN queues
---------

Each IN endpoint has one queue with three positions: the oldest unacknowledged packet, the send cursor and
the tail. A packet joins the tail when ``dma`` opens it. ``in_next`` with ``in_next_valid`` high returns the
packet at the cursor (``in_next_handle`` and ``in_next_stream``, valid in the same cycle) and advances the
cursor. ``in_ack`` acknowledges the oldest sent packet, and ``in_rewind`` moves the cursor back to the oldest
unacknowledged packet so that the packets are sent again. One cycle after ``in_ack`` the packet's tag comes
back to ``dma`` on ``acked``, ``acked_ep`` and ``acked_tag``.

Each endpoint keeps the handle, length and stream of the packet at its cursor in flops, so ``in_next`` is
answered in the same cycle. After ``in_next`` or ``in_rewind`` the next record is read from a table, one
endpoint per cycle, and ``in_ready`` for that endpoint is low for at least two cycles meanwhile. The head and
the cursor each keep the handle of the packet after them, so ``in_ack`` is accepted in every cycle and never
waits for a table read.

``in_flush`` discards every unacknowledged packet of the endpoint, sent or not. The packets leave the queue
in the cycle of the flush, so a packet that ``dma`` opens in that cycle or later starts a new queue, and
``in_next`` sees only the new queue. The discarded packets are kept on a list per endpoint and walked one
every other cycle, in queue order, in cycles without ``in_ack``. Each one is reported to ``dma`` like an
acknowledgement but with ``acked_flush`` high, and is freed under the same Tx Header Buffer rule. A packet
that ``dma`` is still writing is walked once all its words are in the RAM. A second flush of the endpoint
before the walk has finished is appended to its list. ``in_empty`` stays low until the list is empty.
``prot`` must not assert ``in_next`` or ``in_rewind`` for the endpoint in the cycle of its flush.

The packet at the cursor is offered when it is whole, which means every word of it is in the RAM, not only
accepted. If it is the packet that ``dma`` is still writing, it is offered once ``CTRL.CUT_THROUGH`` words are
in the RAM (cut-through, off when the field is 0). While the link read port is reading that packet it
delivers only words already in the RAM and raises ``rd_dry`` when the next word is not there yet. ``ltx``
then ends the DPP as the link layer requires. A word accepted by the DMA write port is counted as in the RAM
16 cycles later. The DMA write port opens its next packet only after its staging buffer has drained, so at
most one packet is ever partly in the RAM.

A word that ``dma`` writes with ``dw.wr_error`` high holds bytes of a payload read that failed on AXI, and
every later word of that packet carries the flag too. The first such word marks the packet by its handle, in a
flop per page (``lud_pbuf_poison``). The mark is cleared when ``dma`` opens a packet on that handle again, or
by a flush. From the next cycle the link read port reads no further word of a marked packet, so it delivers
only words read before the mark, all of them older than the failed one, and then raises ``rd_dry``. ``ltx``
ends the DPP as for any underrun, so a DPP of the packet already on the wire ends with DPPABORT at its
length, and a DPP started later, a replay among them, is all pad. The same word blocks the endpoint, whose
``in_ready`` stays low until ``prot`` flushes its queue (CLEAR_HALT does), so no later packet of it is
offered. A word is counted in the RAM 16 cycles after it is accepted, so the mark always lands before the
failed word could be read.

The DMA page list of a packet is written only when it closes, so until then the table still holds the list
of an earlier packet with the same handle. A read of the packet that ``dma`` is still writing therefore
takes its pages from the DMA write port's own page registers, which gain each page as it is taken, and
reloads them every cycle until the staging buffer has drained. This holds for a first read, a replay and a
send after ``in_rewind``. A lookup of the table in the cycle of the close is not issued for the same
reason.

OUT queues
----------

``prot`` commits a received DPP to an OUT endpoint with ``out_commit`` or returns it with ``out_drop``. A
committed packet is appended to the endpoint's queue without a copy. ``dma`` asks for the head packet of an
endpoint with ``rd_req`` and ``rd_ep``. ``rd_start`` is high for one cycle with ``rd_length``, ``rd_setup``
and the packet's first page ``rd_page`` when the packet starts, and its words follow with ``rd_valid``,
``rd_ready`` and ``rd_last``. ``rd_start`` comes one cycle after the request is taken, because the head packet's record is read from a table first, and
``dma`` holds ``rd_req`` until then. ``out_avail`` stays high for the packet until its ``rd_start``. A
zero-length packet has ``rd_start`` and no words.

``out_commit_handle.length`` is the DPP's length, or 0. A packet committed with 0 is queued as empty: its
``rd_length`` reads 0 and none of its words is read, whatever its DPP held, and its pages are freed as for
any zero-length packet. ``prot`` commits a lost isochronous last packet this way, with ``out_commit_setup``
set, as the end mark of its transfer. Such a commit takes the DPP's pages against the endpoint's quota until
they are freed.

``out_discard`` from ``prot`` (a CLEAR_HALT) names an OUT endpoint whose queued packets are freed. The number
of packets queued in that cycle is taken, so a packet committed later is kept. Once the DMA read port is idle, the
discard takes the drain lookup for itself until it ends, one packet every two cycles, and frees each packet in
the cycle after its lookup without a read. ``dma`` holds ``rd_req`` meanwhile. While it runs, ``out_discarding`` is high and ``out_avail`` of the endpoint is
low, so ``dma`` is not granted the endpoint. Only one discard runs at a time, which ``epsch`` ensures by holding
the next CLEAR_HALT.

Tables and limits
-----------------

.. list-table::
   :header-rows: 1

   * - Table
     - Entries x bits
     - Written by
     - Read by
   * - link page lists (page count, pages 2 to 5, start bank, length)
     - 256 x 50
     - link write port, one cycle after ``close``
     - OUT drain lookup, free queue
   * - DMA page lists (page count, pages 2 to 5)
     - 256 x 35
     - DMA write port, at its close
     - link read port (closed packets), free queue
   * - free pool (page count, five pages)
     - 256 x 43
     - free queue
     - stock refill
   * - IN records (length, stream)
     - 256 x 27
     - ``dma`` open
     - cursor refresh
   * - IN links, two copies
     - 256 x 8
     - ``dma`` open, on the previous tail
     - cursor refresh; head refresh and walk
   * - IN flush joins
     - 256 x 8
     - a second flush, on the old flush tail
     - walk
   * - IN tags
     - 256 x 8
     - ``dma`` open
     - ``in_ack`` and walk
   * - OUT links with the setup and empty flags of the next packet
     - 256 x 10
     - ``out_commit``, on the previous tail
     - OUT drain lookup

A read of a table word in the cycle that it is written is not issued, because the register-file macros return
undefined data, and the written value is forwarded instead. Two limits replace per-page counters with small
tables searched in parallel.

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
     - Reason
   * - Packets held by Tx Header Buffers at once (``thb_take`` without its ``thb_release``)
     - 16
     - ``ltx`` holds at most two Tx Header Buffers of 7 entries
   * - Received DPPs waiting for ``out_commit`` or ``out_drop``
     - 8
     - the ``lw`` disposal rule allows two (one closed, one open), and each slot has 5 pages of the reserve
   * - Pages of one packet
     - 5
     - a 1,024-byte DPP that starts at any bank

Port rules
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Rule
   * - ``lw``
     - ``open`` may come with the first word, and ``close`` with the last. The next ``open`` comes at least one
       cycle after ``close``. At most one word per cycle, never refused. The handle of the DPP is
       ``next_page`` in the cycle of ``open``. ``out_commit`` or ``out_drop`` of a DPP comes in a cycle after
       its ``close`` and no later than the cycle in which the next DPP closes, so at most two DPPs are held.
       ``prot`` meets this because it disposes of a DP in the cycle its header is popped, and every header is
       popped in the cycle it is offered. In the cycle after ``close`` the page count and length are taken
       from the close registers, because the page list is written one cycle later. A DPP takes at most 5
       pages.
   * - ``lr``
     - ``rd_req`` with ``rd_handle`` starts a read and abandons any read in progress. ``rd_ready`` may be low
       in any cycle.
   * - ``dw``
     - ``open`` waits for ``open_ready``. The words of the packet follow it, and the packet closes when
       ``open_length`` bytes have been written. ``open_length`` is at most 1,024. ``wr_error`` comes with a
       word and, once set in a packet, stays set for the rest of its words.
   * - ``dw.flush``
     - Held high by ``dma`` until ``flush_done``. The flush takes effect in the first cycle in which no DPP is
       open on ``lw``, none closed in the cycle before, and every received DPP has been committed or dropped.
       In that cycle every queue, count and port is cleared and every page returns to the stock and pool, and
       ``flush_done`` follows one cycle later. No handle from before the flush may be read after it.
       Tx Header Buffer holds are dropped too. ``ltx`` releases them later, on its next entry to U0 from
       Polling or Hot Reset and before its next ``thb_take``, and every release that matches no hold until
       that take is ignored. This is safe because the link cannot replay a header from before a USB reset.

Parameters and checker
----------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``RESERVE_PAGES``
     - 40
     - Pages kept for received DPPs.

``lud_pbuf_chk`` is bound to ``lud_pbuf`` and keeps its own owner state for every page. It asserts that a page
is taken only while free, that a packet is freed only while its first page is in use, and that a packet
returns to the pool only once with every other page of its list still in use (no page on two lists), that
the free count equals the pages it knows to be free (none lost), that ``dma`` never takes a page while the
free and received pages are at or below the reserve, that a page is ready whenever the link write port asks
and a link write word is never refused, that the free queue never overflows, that the limits in the table
above hold, and that the read ports hold a word until it is taken or a new read abandons it. It also
asserts that a commit or drop never names the DPP still open on ``lw``, that every earlier DPP has been
committed or dropped by the cycle in which the next one closes, that ``lw.open`` never comes while a DPP is
open, that a flushed endpoint gets no ``in_next`` or ``in_rewind`` in the cycle of its flush, and that
``acked_flush`` comes only with ``acked``, and that the link read port never delivers the last word of a
marked packet.

Verification
------------

The testbench ``dv/pbuf/tb_pbuf.sv`` drives all four ports through ``lud_pbuf_flat`` with random gaps on every
side and checks every word, length, setup flag and acknowledged tag against its own model of the queues. It
runs a phase with every port offered a word in 95% of cycles, store and forward with the quotas exhausted,
cut-through at 4 words, oversubscribed IN quotas (only the reserve limits ``dma``), a reset in mid-traffic
followed by opens on both write ports in the first cycle, and a flush in mid-traffic with a received DPP not
yet disposed and the link read agent still holding Tx Header Buffer entries, each phase drained to ``idle``.
The agent releases those entries after ``flush_done``, and the checker must accept the releases. Three directed phases follow. In the first, OUT packets are
committed and held until they take at least 40 pages of OUT quotas that add up to 200, and ``dma`` must then
be admitted for an IN packet within 64 cycles, because the free pages still cover the reserve, the unused OUT
quota and the packet. In the second, ``dma`` queues at least 24 short packets on one endpoint, the endpoint is
flushed, and it is flushed again after ``dma`` has opened more packets on it while the first list is still
being walked. In the third, cut-through is at 4 words and ``dma`` offers a word in one cycle out of five, so
the link read port starts long packets before their first page is written, some of them on a handle whose
last IN packet had another page count. Past the first page, some reads are started again before the close,
either as a replay of the same handle or by ``in_rewind`` and a new ``in_next``. The run fails unless each of
these happens. The link read agent keeps at most 14 packets held by Tx Header Buffers. Commits and drops come
one to three cycles after the DPP's close, and a DPP still waiting when the next one closes is committed or
dropped in that cycle. IN flushes are issued at random on endpoints with unacknowledged packets, including
packets being read by the link read port and packets ``dma`` is still writing, and 6% of the acknowledgements
come with a rewind or a flush of the same endpoint in the same cycle. Every acknowledged and flushed tag is
checked per endpoint in order, and at each idle point every endpoint's ``in_space`` and ``out_space`` must
show its whole quota. ``make -C dv/pbuf test`` runs both simulators.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Verilator 5.052 ``--timing``, checker bound, ``TRAFFIC_CYCLES`` 60,000
     - pass: 2,365 OUT packets, 1,964 IN sends, 1,582 acknowledgements, 1,045 flushes of 1,472 packets, 14
       flushes during a walk, 99 acknowledgements with a rewind or flush, 450 DPPs disposed of in the cycle
       of the next close, 198,661 words checked
   * - Same run, cut-through phase with slow ``dma`` writes
     - 20 reads started before the first page was written (8 on a handle last held with another page
       count), 20 replays and 15 sends after ``in_rewind`` before the close
   * - Same run, phase with 95% offered load on every port
     - words per 100 cycles, all four ports at once: DMA write 77, DMA read 75, link write 94, link read 71
   * - Icarus 13 on the Yosys netlist, ``TRAFFIC_CYCLES`` 4,000
     - pass: 610 OUT packets, 395 IN sends, 273 acknowledgements, 339 flushes of 422 packets, 5 flushes
       during a walk, 15 acknowledgements with a rewind or flush, 81 DPPs disposed of in the cycle of the
       next close, 36 reads started before the first page was written (7 on a handle last held with another
       page count), 75 replays and 49 sends after ``in_rewind`` before the close, 44,687 words checked

``tb_pbuf`` keeps ``dw.wr_error`` low. Marked packets are covered at the top level by
``test_axi_error_in_beats`` with the checker bound.

The shortfall from 95 in the full-load phase is the packet boundaries of the testbench agents (a cycle or
two between packets and the wait for a whole packet before it is sent), not refused words. An OUT packet
starts one cycle after its request, which costs the DMA read port one cycle per packet.
