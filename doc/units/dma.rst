dma
===

``lud_dma`` moves payload between ``pbuf`` and memory over the AXI4 manager port and writes the event ring.
It serves one IN endpoint and one OUT endpoint at a time, as offered by ``epsch``, while the AXI transactions of
earlier services are still in flight. The memory formats and the ordering rules that software sees are given in
:doc:`../interface_memory`.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``lud_dma``
     - Power status, the AXI channels, stream contexts, errors and the event ring around the transfer engines
   * - ``lud_dma_xfer``
     - The transfer engines: the descriptor rings with the IN prefetch and its completions and the OUT drain,
       between ``pbuf`` and the AXI request channels
   * - ``lud_dma_report``
     - Reset sequence, the event sources of ``prot`` and ``epsch``, and the event ring
   * - ``lud_dma_ring``
     - The IN and OUT services with their fetch units, descriptor read and write-back arbitration
   * - ``lud_dma_service``
     - Service sequencing and the ring write-back, one instance per direction
   * - ``lud_dma_error``
     - Endpoint halts and error events
   * - ``lud_dma_fetch``
     - Descriptor reads ahead of use, link descriptors, ring write-back state, one instance per direction
   * - ``lud_dma_dcache``
     - Descriptors kept across services, one entry per endpoint, inside each fetch unit
   * - ``lud_dma_in``
     - IN packet sizing, payload read bursts, realignment into ``pbuf`` words
   * - ``lud_dma_done``
     - IN descriptors waiting for the host acknowledgement
   * - ``lud_dma_out``
     - OUT packets from ``pbuf`` into descriptor buffers, write bursts with strobes, setup packets
   * - ``lud_dma_iso_end``
     - The ends of isochronous OUT transfers whose last DPH came alone, placed among the endpoint's packets
   * - ``lud_dma_evt``
     - Event arbitration and the event ring, inside ``lud_dma_report``
   * - ``lud_dma_sctx``
     - Stream-context reads and write-backs for ``epsch``
   * - ``lud_dma_axi_rd``, ``lud_dma_axi_wr``
     - AXI request arbitration, ID routing and outstanding counts
   * - ``lud_dma_skid``
     - Output and skid register pair used on AR, AW, W and R

Service
-------

``epsch`` offers an endpoint with ``svc_valid``, its index, configuration, ring state and ``svc_stream`` (the
stream whose ring is offered, 0 for an endpoint without streams). Each direction has its own service, fetch
unit and engine, so an IN service and an OUT service run at once. ``svc_ready_dir`` has one bit per direction
(bit 0 OUT, bit 1 IN) that is high while that service is free, ``CTRL.RUN`` is 1, no reset sequence runs and
the fatal state is clear. ``svc_ready`` is the bit of the offered endpoint's direction, so an offer waits only
for its own direction. ``epsch`` should offer only endpoints whose direction is ready, because a held offer
of one direction keeps the other direction's service idle. The service then runs until one of these holds at
a packet boundary:

* IN: the ring is empty and no packet can be sized, or ``in_space`` of the endpoint is 0. ``in_space`` reads
  as 0 while ``epsch`` raises ``in_hold`` for the endpoint.
* OUT: no committed packet is queued and no isochronous end is due (see Isochronous rings), or the ring is
  empty and the descriptors at hand cannot take a packet.
  In both cases the service first waits until the head descriptor has been read (or the ring is found empty)
  and completes every head descriptor of length 0.
* 64 packets have been started in this service.
* An error was found on the endpoint, or a reset started.

``dma`` stops fetching, waits for its descriptor reads to return (and still takes them), and writes the ring
back with ``upd_valid``.
When both services write back in the same cycle the IN service goes first and the OUT service follows in the
next cycle. The service stream goes into ``dw.open_stream`` of every IN packet and into the ``stream`` field
of every transfer event of the service. The write-back holds the first descriptor not yet used up, with
``desc_valid``, the current buffer address, ``remain`` and ``done``, so a partly used descriptor is not read
again. When no descriptor is held, the write-back names the next descriptor to read, and ``done`` keeps the bytes
of it still to skip from a ring offered by a stream context. ``upd_no_work`` is high when the ring was found empty
and no descriptor is held. On a reset the ring
state that came with the offer is returned unchanged.

A ring offered without a descriptor (``desc_valid`` 0) and with ``done`` non-zero comes from a stream context.
The first descriptor read for it is entered with ``done`` bytes already used, at ``address`` plus ``done``.

When an IN packet is sized, ``pos_valid`` reports the endpoint and the ring position of its first byte
(``pos_context``: descriptor address, cycle state and the bytes of that descriptor used before it), from
which ``epsch`` rewinds a stream that the host leaves.

Descriptor fetch
----------------

``lud_dma_fetch`` keeps up to five descriptors of the served ring (four for IN) and reads ahead at
consecutive addresses, with reads in flight counted against those places. The two fetch units take turns at
the descriptor read port. Responses return in order on ID 1, and a queue of one bit per read in flight (16
places for the nine reads that both units can have in flight) sends each response to the unit that asked
for it. A link descriptor
redirects the read pointer and may invert the cycle state. Responses of reads issued past a link, past the end
of the ring or past a fault carry an older epoch and are dropped. A descriptor whose cycle bit does not match
marks the ring empty. A read error, an unknown type or a link to a link is a fault.

Responses that return after the service has stopped are still placed, so that the descriptors read ahead can
be kept. A fault among them is not reported and only ends the reading, and the next service of the endpoint
reads that descriptor again and reports it then.

Kept descriptors
----------------

Each fetch unit has a table with one entry per endpoint of its direction (``lud_dma_dcache``, 16 entries in a
``lud_ram_1r1w``) for the descriptors that a service read ahead and did not use. At the write-back, entry 0
goes to ``epsch`` in the ring state as before, and entries 1 to 4 (1 to 3 for IN), their count and the point
where reading resumes (the read pointer, cycle state and whether the last descriptor taken was a link) are
written to the endpoint's table entry. The entry is tagged with the ring state that ``epsch`` will offer next (the stream,
the dequeue pointer and cycle state of entry 0, and ``desc_valid`` set). Nothing is kept after a fault, a
reset sequence, or a service during which the entry was dropped, and nothing is kept unless entry 1 is valid.

The table is read with the offered endpoint while ``svc_valid`` is high, and its tag is compared with the
offered ring state in the cycle after the start. On a match the kept descriptors are placed behind entry 0
and reading resumes behind them, so a switch back to the endpoint starts with up to five descriptors (four for IN) and
waits for no descriptor read. On a mismatch the fetch unit reads from the ring state as before. No
descriptor read is issued in that cycle in either case. An entry is used once, so a hit clears it until the
next write-back.

An entry is dropped, and a service running on its endpoint keeps nothing, on each of the following:

* any endpoint command written for the endpoint (``csr.ep_cmd``), which covers STOP, HALT, CLEAR_HALT and
  SET_DEQ, the only points after which software may change a descriptor it has posted,
* ``halt_req`` for the endpoint after an AXI error,
* the endpoint's ``EP_CFG.ENABLE`` low,
* a reset sequence or ``CTRL.RUN`` low, which drop every entry.

A SET_DEQ also leaves ``desc_valid`` clear in the ring state, so its tag can never match. A doorbell alone
drops nothing, because a kept descriptor already had its cycle bit set and software may not change it, and
reading resumes at the slot after the last kept descriptor, where a new descriptor is found.

IN prefetch
-----------

A packet is sized before its first read, because ``pbuf`` and ``ltx`` need its length. The length is the
maximum packet size, or less where the transfer ends first, taken over the chain of held descriptors. When
four held descriptors do not reach the maximum packet size the packet ends at the fourth and is sent short.
A packet is started only while ``in_space`` exceeds the packets already planned but not yet opened in
``pbuf``.

Each packet is read in bursts of at most 16 beats that never cross a 256-byte boundary, and each burst holds
bytes of one descriptor and one packet. Read requests are issued back to back, up to 16 in flight across all
read IDs, and every burst leaves a segment record (start offset, byte count, packet data) in a 32-entry queue
in issue order. The record at the head of the queue is copied into a register one cycle before it is used,
so the realigner never waits on the queue's read multiplexer. Payload data returns in order on ID 0. The
realigner shifts each beat down by its start offset and appends its valid bytes to a 32-byte window, and a
word goes to ``pbuf`` whenever 16 bytes are held or the packet ends. A beat that ends a packet with more than
16 bytes held takes a second cycle for its last word. The realigner opens the packet in ``pbuf`` before its
first word. Words reach ``pbuf`` from an output register with a skid register behind it, so
``dw.wr_valid``, ``dw.wr_data`` and ``dw.wr_error`` are flops and ``dw.wr_ready`` only moves those registers.
A beat with an error response sets ``dw.wr_error`` on every word that holds its bytes and on every later word
of its packet, so ``pbuf`` can stop the packet before its bad word reaches the link (see :doc:`pbuf`). The
halt follows through ``lud_dma_error`` a few cycles later.

A reset sequence can cut a packet before its last burst is issued. The returning beats of its bursts are taken
and dropped, and the realigner (window, fill count, open and error state) and the count of packets not yet
opened are held empty for the whole sequence, so the next packet starts on an empty window.

Packets of an endpoint carry an 8-bit tag that counts per endpoint. When the descriptor that holds a packet's
last byte is used up, and it has ``ioc`` set, its address and the packet tag enter ``lud_dma_done`` (16
entries). ``pbuf`` returns the tag when the host has acknowledged the packet, and the entry's transfer event
is then written. A packet that ``prot`` flushed (a stream switch or a new setup) returns its tag with
``acked_flush``, and the entry waiting for it is dropped without an event, because its data never reached
the host. An entry waits for every older entry of its endpoint, so events of one endpoint keep
descriptor order. A full table holds the planner before it takes the next ``ioc`` descriptor.

OUT drain
---------

``lud_dma_out`` asks ``pbuf`` for the head packet of the endpoint once the descriptors at hand can take a
whole packet (they hold the maximum packet size, or end a transfer). The test sums the held descriptors as
a tree of adds. Five places are needed because the first descriptor may be partly used by the previous
packet, and the four behind it then meet the four-descriptor rule of the memory chapter. Each packet is cut into write bursts under
the same limits as reads. The address channel takes a request per cycle and the write data follows in grant
order. Bytes come from ``pbuf`` words through a 32-byte window and are placed at the buffer offset, with
``axi_wstrb`` set for those bytes only and every other byte of the beat driven as zero.

A descriptor completes when the packet data fills it, when a short packet ends the transfer in it, or when a
packet overruns the last descriptor of a transfer (``CC_BABBLE``, the rest of the packet is read and
dropped). A zero-length packet completes the head descriptor with ``CC_SHORT``. A descriptor of length 0 at
the head completes at once with ``CC_SUCCESS`` and takes no packet. On an endpoint with streams it completes
only in the next service of its stream, because ``epsch`` offers such an endpoint only with a packet queued.
After a short packet the remaining descriptors of the transfer are skipped.
Each burst and each completion without a burst leaves a record in a 32-entry queue. Records leave in order,
a burst record with its B response (in order on ID 0), and its completion event is written then. While a
completion event waits, for example behind a full event ring, the B responses of all 32 records can arrive,
so the count of responses waiting and their error flags cover the whole queue. No write is issued while the
queue is full. The 32-byte window that holds bytes read from ``pbuf`` ahead of their writes is emptied when a
reset sequence has cut a packet and its last granted burst has been written.

Writes are issued as soon as a packet is committed and a descriptor can take it, so the writes in flight
follow the link. At Gen 2x1 a 1,024-byte packet arrives about every 290 core cycles, and with 1 us of write
latency (320 cycles) 4 to 8 bursts are in flight. The window of 16 fills only when packets have waited in
``pbuf``, for example for a descriptor. A 1 MiB OUT run (``test_bulk_out_1m``, seed 1) measured 1,012 service
starts for 1,024 packets, no cycle in which the window held back a write, and at most 13 writes in flight.
Before descriptors were kept across services, every service start waited one memory latency for its
descriptor, packets queued in the meantime, and the drain that followed filled the window.

A setup packet at the head of the EP0 OUT queue is taken between packets of any service, and its first eight
bytes become a setup event.

Event ring
----------

Six sources feed ``lud_dma_evt`` in round robin: endpoint errors, OUT completions, IN completions, setup
packets, ``prot`` and ``epsch``. The chosen event is taken into a one-entry register, and its source is
released then. The next event is taken in the cycle in which the held one is issued. An event is issued when
the ring has room (``EVT_ENQ`` + 1 differs from the
``EVT_DEQ`` of the previous cycle), with at most eight event writes in flight on ID 3. ``EVT_ENQ`` advances
and ``evt_written`` pulses for each OKAY response. An error response sets ``STATUS.DMA_FATAL``, after which
no AXI request is issued until ``CTRL.RUN`` is written to 0.

Isochronous rings
-----------------

An isochronous endpoint uses the same cycle-bit ring, descriptors, doorbell and commands as a bulk endpoint,
with one transfer (a descriptor, or a chain of them) for each service interval that carries data. The rules
below hold at every speed. Only how the bus marks the last packet of an interval and when a request or an
interval counts as missed depend on the speed, and ``prot`` (SuperSpeed) and ``hs`` (USB 2.0) report these
through the same flags and events.

.. list-table::
   :header-rows: 1

   * - Item
     - IN
     - OUT
   * - Transfer
     - The data of one service interval, cut into packets of MAX_PACKET bytes. The packet that holds the last
       byte of the transfer is the interval's last packet, short or not.
     - The buffer for one service interval. The interval's last packet ends the transfer.
   * - Interval's last packet on the bus
     - SuperSpeed: the DP carries LPF. USB 2.0: the last transaction of the microframe.
     - SuperSpeed: a DP with LPF, the end mark of a lost one, or a short DP. USB 2.0: the last transaction of
       the microframe, or a short packet.
   * - Which interval a transfer serves
     - The first interval in which the host asks for data after its packets are queued. An interval with
       nothing queued consumes no transfer.
     - The interval whose packets fill it. An interval with no data consumes no transfer.
   * - Completion
     - When the packet holding the descriptor's last byte has been sent. Nothing waits for the host,
       because the host never acknowledges an isochronous packet.
     - As for bulk, on the B response of the descriptor's last write.
   * - Transfer event
     - Only for a descriptor with ``ioc``.
     - For a descriptor with ``ioc``, and for the descriptor in which the interval's last packet ends the
       transfer early, whether or not ``ioc`` is set.
   * - Missed interval
     - The host asked and no whole packet was queued. The bus gets a zero-length packet and no transfer is
       consumed. An ``EVT_ISO`` event with ``CC_ISO_MISSED`` and NO_DATA follows.
     - The interval ended with no packet taken. No transfer is consumed. An ``EVT_ISO`` event with
       ``CC_ISO_MISSED`` and NO_DATA follows, with BAD_DPP or NO_SPACE if a packet was dropped.
   * - Dropped packet
     - none
     - A packet with a bad CRC (BAD_DPP) or for which the endpoint's QUOTA had no room (NO_SPACE) is dropped
       and not written. An interval with data and a drop raises ``CC_ISO_ERROR`` with the flags.

An OUT interval's last packet ends the transfer as a short packet does: the descriptor holding its last byte
completes with ``CC_SHORT`` and the residue, unless the packet fills that descriptor and it is the last of the
transfer, when it completes with ``CC_SUCCESS``. The rest of the transfer's descriptors are skipped. The end
of a transfer travels with the packets. A transfer also ends with its interval when the last packet is lost
(a bad DPP with LPF, or one that finds no room): ``prot`` then queues the lost packet's pages as an empty
packet with the mark (see :doc:`prot`), which ``pbuf`` hands over with a length of 0. ``dma`` writes nothing
for it and completes the transfer's current descriptor with ``CC_SHORT`` and its residue, as for a
zero-length packet, so the next interval starts a new transfer. The interval's ``EVT_ISO`` event
(``CC_ISO_ERROR`` with BAD_DPP or NO_SPACE) reports the lost data. When the lost packet's DPH came without its
DPPSTART there are no pages to queue, and ``prot`` reports the end on ``iso_end.lost_last`` instead.

``lud_dma_iso_end`` places such an end. It counts for each OUT endpoint the packets that ``prot`` committed
(``iso_end.commit``) and ``dma`` has not yet started on ``dr``. A CLEAR_HALT discard (``iso_end.discard``)
clears the endpoint's count and the ``pbuf`` flush clears every count. The packets of ``hs`` are not
counted, and a start never takes a count below 0. A lost end falls after the last packet that its endpoint
committed before it. While that packet is queued, the end is kept as a mark on the packet's first page, which
``prot`` gives with each commit (``iso_end.commit_page``) and ``pbuf`` with each start (``dr.rd_page``). When
the packet starts, the end becomes the endpoint's owed end. A lost end whose packets have all started is owed
at once. ``pbuf`` holds a page in at most one queued packet, so one mark per page keeps every lost end of
every endpoint in its place, however many intervals ``dma`` is behind. ``prot`` sends an end only after a
packet of its interval is committed, so an endpoint never has two ends without a packet between them.

An end is due at the endpoint's next service interval boundary after it (``iso_end.boundary``), or as soon
as a later packet of the endpoint is committed, because that packet belongs to the next interval. While the
owed end is not yet due, the endpoint is held: ``lud_dma_out`` starts none of its packets, and ``epsch``
sees no packet waiting for it. When the owed end is due, ``epsch`` serves the endpoint as if a packet
waited, the OUT service does not end for lack of packets, and ``lud_dma_out`` completes the head descriptor
before it asks ``pbuf`` for another packet, in the same way as for an empty packet with the mark, and skips
the rest of its transfer. ``lud_top`` gives ``epsch`` the ``out_avail`` of ``pbuf`` with the held endpoints
removed and those whose end is due added. Each interval's transfer completes with ``CC_SHORT`` and its
residue once its packets are written and its end is due, and the packets committed after the end go to the
next transfer.

Every end of an endpoint is cancelled by any endpoint command on it (STOP, SET_DEQ and CLEAR_HALT among
them), by a halt, by the endpoint being disabled and by a USB reset. The marks of the packets queued at the
cancel are void, and those packets are written as ordinary packets. A lost end that comes after the cancel
is kept.

A packet that overruns the transfer completes it with ``CC_BABBLE``, as for bulk, so an OUT transfer must hold the
interval's largest payload, (MAX_BURST + 1) x (MULT + 1) x MAX_PACKET bytes. An IN transfer larger than the
host asks for in one interval runs on into the next interval, so software posts exactly one interval's data
per IN transfer.

Software matches transfers to intervals with the BUS_INTERVAL field of their transfer events and of the
``EVT_ISO`` events. A transfer event carries the bus interval counter of the cycle in which ``lud_dma_evt``
issues it. With the event ring not full that is the interval of the completion, or the one after it when the
completion falls within a few microseconds of a boundary (the write latency of an OUT descriptor, or the event
queue). An IN packet's completion follows its DP within a few cycles. The stamp comes from the SuperSpeed bus
interval counter in ``prot`` only. On USB 2.0 that counter is not synchronized, so VALID reads 0 there. The
microframe number of ``hs`` has the same 14-bit form (frame number times 8 plus microframe) and is the value to
stamp when ``hs`` is the active speed, which is not wired yet.

Inside ``dma`` the isochronous path differs from bulk in three places. ``lud_dma_in`` sets bit 0 of
``dw.open_stream`` on the packet that ends a transfer, so ``pbuf`` hands the mark to ``prot`` as bit 0 of
``in_next_stream`` (an isochronous endpoint has no streams). ``lud_dma_out`` reads ``dr.rd_setup`` of a packet
on an endpoint other than EP0 as the interval's last packet. ``lud_dma_evt`` adds BUS_INTERVAL and VALID to the
transfer events of isochronous endpoints.

Stream contexts
---------------

``lud_dma_sctx`` serves the stream-context cache of ``epsch`` over ``lud_sctx_if``. A request asks for one
context to be read or written back whole, at the address that ``epsch`` computes from the endpoint's context
array. The response returns the requester's slot, so ``epsch`` needs no search to place it.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (dma)
     - Meaning
   * - ``req_valid``, ``req_ready``
     - in, out
     - Request handshake. The request must be held until ``req_ready``.
   * - ``req_write``
     - in
     - 1 writes ``req_context`` back, 0 reads the context.
   * - ``req_ep``, ``req_stream``
     - in
     - Endpoint and stream, used for the halt and the error event.
   * - ``req_slot``
     - in
     - Cache slot, returned with the response. A slot has at most one access open.
   * - ``req_addr``
     - in
     - Bits [39:4] of the context address.
   * - ``req_context``
     - in
     - Context to write (``sctx_t``: ``cycle``, ``kind``, ``deq``, ``done``).
   * - ``rsp_valid``
     - out
     - One-cycle response. It cannot be stalled.
   * - ``rsp_write``, ``rsp_slot``
     - out
     - The kind and slot of the request answered.
   * - ``rsp_error``
     - out
     - The access ended with SLVERR or DECERR, or was not made because of the fatal state. A context read
       with an error must not be installed.
   * - ``rsp_context``
     - out
     - Context read, valid for a read without error.

A request is taken into a register, so ``req_ready`` is a flop and one request is taken every second cycle.
Up to four accesses are open at once, counted from the AXI grant until the response has left. Reads return in
request order among reads and write-backs in request order among write-backs, but a read and a write-back can
answer in either order. A read whose address matches an open write-back waits for that write's B response,
because AXI does not order a read behind a write of the same ID. ``epsch`` must not write a context back while
a read of it is open, and must keep the context of the stream in service out of eviction until
``upd_valid``. Up to two responses arrive in one cycle (an R beat and a B response) and wait in a four-entry
queue.

An error response is also queued for ``lud_dma_error``, and no new access is issued until that queue is
empty, so it cannot overflow. The error halts the endpoint and writes an endpoint-error event with
``CC_AXI_ERROR``, the context address and the stream, under the same once-per-service rule as payload errors.
During a reset sequence, while quiesced or in the fatal state no access is issued, and accesses already
issued complete and respond normally, because the cache belongs to ``epsch``.

A request taken in the fatal state, or waiting when it begins, is never issued. It is answered with
``rsp_error`` as soon as the response queue has room, and it raises no halt and no event. Software may reuse
the context array once it has cleared RUN, so a write-back held across RUN 0 and issued after RUN 1 would
overwrite memory that is no longer the block's. ``epsch`` installs nothing from such a read, and the stream is
refused until its array is loaded again, which software does after the disconnect that RUN 0 causes.

Errors
------

A read error on IN payload, a write error on OUT payload, a descriptor fault or a stream-context error queues
an endpoint-error event. Every fault of a cycle is queued (two descriptor faults, IN payload, OUT payload and
a context fault), in that order, in an eight-entry queue. A context fault is taken only while five places
are free, so it waits rather than overflow the queue, and the checker asserts that no fault is lost.
``halt_req`` is raised for the endpoint first, and the event follows. Further errors of the same endpoint are
not reported again until ``epsch`` offers it again, and IN descriptors of that endpoint waiting
for acknowledgement are dropped, so they never complete.

A service that faults keeps its endpoint until its own payload has landed (the IN engine or the OUT engine
drained), so that no late error of it is reported against a later service. The payload reads of an IN
service may still be in flight after the service has ended. ``in_flight`` on ``lud_ep_dma_if`` has one bit
per IN endpoint that is high from the planning of a packet until its last word is written to ``pbuf``, and
``epsch`` holds a CLEAR_HALT of that endpoint while it is high. Every bit is also high while the tail word of
any packet waits, or a word is held in the output registers for ``pbuf``.

``out_flight`` has one bit per OUT endpoint that is high from the grant of a payload write burst of that
endpoint until its record leaves with the B response. ``epsch`` holds a CLEAR_HALT of an OUT endpoint while
its bit is high.

Reset
-----

``prot`` or ``epsch`` signals a Hot Reset, Warm Reset, disconnect or USB 2.0 bus reset by presenting an ``EVT_RESET``
event on its event port. ``dma`` holds that event and:

#. ends the current service without advancing the ring, starts no packet and issues no burst,
#. drops IN payload as it returns and lets granted OUT bursts finish,
#. waits until no AXI transaction is outstanding,
#. holds ``dw.flush`` until ``pbuf`` answers ``flush_done`` and clears the IN completion table (``pbuf``
   answers once no received DPP is open or waiting for ``prot``),
#. writes the held event to the ring.

AXI port
--------

Every AXI output of ``dma`` comes from a flop, and every AXI input ends at a flop inside ``lud_dma_axi_rd`` or
``lud_dma_axi_wr``. AR, AW and W each have an output register and a skid register (``lud_dma_skid``). Reads
are granted to descriptors first, then contexts, then payload. Writes are granted to events first, then
contexts, then payload, and the single beats of events and contexts wait in the write-order queue. A request or write beat is
granted while the skid register is empty, so no grant waits on ``axi_arready``, ``axi_awready`` or
``axi_wready``. R has a buffer of the same form: ``axi_rready`` is high while its skid register is empty, and
the engines see the beat one cycle after it is taken. A read burst counts as outstanding until its last beat
is taken at the port, and ``dma_axi_idle`` also waits for the buffer to empty. Each register stage adds one
cycle of latency and no bubble.

.. list-table::
   :header-rows: 1

   * - Channel
     - Registers
     - Latency added
   * - AR, AW
     - request, skid
     - 1 cycle from grant to valid
   * - W
     - beat, skid
     - 1 cycle from the engine to ``axi_wvalid``
   * - R
     - beat, skid
     - 1 cycle from ``axi_rvalid`` to the engine

Power
-----

``dma_axi_idle`` is high while no AXI transaction is outstanding or requested. ``dma_busy`` is high while a
service, a reset sequence, an engine, an error or an event is pending. While ``dma_quiesce`` is high no new
AXI request is issued, and transactions already issued complete.

Parameters and checker
----------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``FETCH_DEPTH``
     - 5
     - Descriptors held per OUT service, at least 5 for the OUT rule of the memory chapter
   * - ``IN_FETCH_DEPTH``
     - 4
     - Descriptors held per IN service, at least 4 because IN packets are sized over four
   * - ``SERVICE_PACKETS``
     - 64
     - Packets started before a service ends

``lud_dma_sctx_chk`` is bound to ``lud_dma_sctx``. It asserts that a context request holds until taken,
that a slot has one access open at a time and a response only for an open slot, that the access,
response and error counts stay within their queues, that no access is issued in the fatal state, and that
a request taken in it is answered with an error.

``lud_dma_chk`` is bound to ``lud_dma``. It asserts that AR, AW and W hold their payload until ready, that
every burst is 16 beats or fewer, starts on a 16-byte boundary and stays inside 4 KiB, that its own counts
of reads and writes outstanding stay at 16 or below, and that every transfer event names a descriptor that
was used up after the previous event of the same endpoint. It also asserts that kept descriptors are placed
only in the cycle after a service start, that a service which read no descriptor and followed no link writes
back the dequeue pointer, cycle state and ``done`` it was offered, that neither the IN realigner nor the OUT
window holds a byte above its count, that an IN packet opens on an empty realigner, that a reset sequence
ends with no IN burst in flight, and that its own count of OUT write responses waiting for their records
equals the engine's count, stays within the 32-entry queue and is never zero when a burst record leaves. Run with ``+DMA_STATS``, it prints the service starts, those on kept
descriptors and the descriptor reads at the end of the simulation.

Verification
------------

``dv/dma/tb_dma.sv`` runs ``lud_dma_flat`` against its own AXI memory model (150 to 190 cycles of read
latency, random ready and valid on every channel, SLVERR above 0xF0000), a ``pbuf`` model and an ``epsch``
model. The expected IN packet bytes, OUT memory image and events are computed in the testbench from the
descriptors and packets. It covers unaligned scatter-gather across 4 KiB boundaries, a link descriptor, a
zero-length IN transfer whose packet comes back flushed (no event, and the later completions of the endpoint
still follow), short, zero-length and babbling OUT packets, a setup packet, a read error that halts an
endpoint, and a bus reset with payload reads outstanding. Two more OUT endpoints hold descriptors of length 0.
On one of them three such descriptors (two with ``ioc``) are the whole ring and no packet ever comes, so their
events and the advanced ring must come from a service without a packet. On the other a descriptor of length 0
is followed by a full one, a second of length 0 and a last one for which no packet comes, so the events must
keep ring order and the last descriptor must stay in the ring without an event. Every cycle it checks
``out_flight`` against its own count of payload writes outstanding for each of the two OUT endpoints that
receive packets. The IN and OUT endpoints are offered with stream IDs 5 and 3, and the testbench checks the
stream of every IN packet and transfer event. Its ``epsch`` model offers an endpoint only when
``svc_ready_dir`` shows its direction free, checks that no direction ever holds two services and that every
write-back names an endpoint in service, and counts the cycles in which an IN and an OUT service run together,
which must not be zero. Outside the IN packets whose rate is measured, the IN endpoint's ``in_space`` drops to
0 for 300 to 600 cycles at random, so its services end with descriptors at hand and start again on kept ones,
and an endpoint command for a random endpoint comes about once in 512 cycles and drops that endpoint's kept
descriptors. In Verilator the testbench counts the service starts that took kept descriptors, which must not
be zero. Every cycle it also checks that ``busy`` is high while an engine holds a packet or a word at a
``pbuf`` port (``dw.open``, ``dw.wr_valid`` or ``dr.rd_req``), because such an engine is pending.

Beside the data traffic an ``epsch`` model makes 87 stream-context accesses to one endpoint's context array:
six write-backs each read again at once, a read of every context that the testbench placed in memory, 60
random reads and write-backs, then a read error and two write errors on two other endpoints. It keeps its
own copy of every context, packs the expected memory entries from the memory format, and checks each read
response, each response kind and error flag, the memory after the write-backs, the single-beat shape and
ID 2 of every context access, and that no context read is accepted on the bus while a write-back to the same
address is outstanding. The errors must halt both endpoints and write one event each, with the stream, and
the second error of an endpoint must raise none. It checks that only words of the failed endpoint carry
``dw.wr_error`` and that at least one does. ``make -C dv/dma test`` runs it in both simulators.

The bus reset comes while an IN packet from an unaligned buffer is part read and an OUT packet is part
written into an unaligned buffer, with 40 OUT packets queued. The ``pbuf`` model drops every queued packet on
``dw.flush``. After the reset event both data endpoints get new rings, and the first IN and OUT packets after
it are checked byte for byte, so bytes left from a cut packet in the realigner or the OUT window show up as
wrong data. The OUT ring also holds a transfer of five descriptors (700, 2, 52, 23 and 3 bytes) that takes a
512-byte packet and then a 267-byte one, which needs the fifth descriptor because the first packet leaves
188 bytes in the first. An IN ring is then offered as a stream context would offer it, without a descriptor
and with 300 bytes done, while ``in_space`` is held at 0, so the service ends before it reads a descriptor.
Its write-back must keep the dequeue pointer and the 300 bytes, and the packets that follow must start 300
bytes into the buffer. Last, the event consumer stops while one OUT transfer of 104 chained 256-byte
descriptors with ``ioc`` takes 52 packets, so the event ring fills (``EVT_ENQ`` one behind ``EVT_DEQ`` after
20,000 cycles) and the record queue fills with bursts whose responses have returned. When the consumer reads
again every event must arrive in order and the memory must match.

With ``+iso`` the IN and OUT endpoints of the data traffic are isochronous and ``iso_interval`` is held at a
fixed value. The testbench then expects bit 0 of ``dw.open_stream`` set on exactly the packet that ends each IN
transfer, the fixed counter and VALID in every transfer event of those endpoints, and the OUT transfers below.
In the first a full packet with the ``pbuf`` mark (LPF) ends a 2,000-byte descriptor after 1,024 bytes with
``CC_SHORT`` and a residue of 976. In the second an empty packet with the mark, the end mark of a lost last
packet, ends a 3,000-byte descriptor after one full packet with ``CC_SHORT`` and a residue of 1,976. A third
3,000-byte descriptor takes one full packet, and the next packet (700 bytes with the mark) is committed right
after a lost end on ``iso_end.lost_last``, whatever the packets ahead of it are doing. The ``pbuf`` model
reports every packet on ``iso_end.commit`` a cycle before it offers it, and gives the service interval
boundary 300 cycles after each lost end. The third descriptor must complete with a residue of 1,976 and the
packet must land in the fourth, which completes with a residue of 1,300. A fifth 3,000-byte descriptor takes
one full packet followed, once every packet has started, by a lost end and no packet, and must complete
with a residue of 1,976. Last, the OUT endpoint is kept out of service while three full packets are
queued for a 700-byte descriptor with ``ioc`` chained to a 2,000-byte one, with a lost end between the
first and the second. An endpoint command on the endpoint then voids that end, and a second lost end follows
the command with no packet behind it. Random endpoint commands are stopped for this case. Once the endpoint
is served, the three packets must be written byte for byte as ordinary packets, and the first descriptor
must complete with ``CC_SUCCESS`` and the second with ``CC_SHORT`` and the residue that the testbench
computes from the descriptors and packets (1,164). ``make -C dv/dma test`` runs this in Verilator only,
with seed 2.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Verilator 5.052 ``--timing``, checkers bound
     - pass: 35 IN packets, 108 OUT packets, 132 events, 89 context requests answered (two of them in the
       fatal state without an access, 9 reads held behind their own write-back), 16 reads outstanding reached, 3,672 cycles with an IN and an OUT service at once, 13
       words marked with a read error, 40 space gaps, 52 endpoint commands, 229 service starts on kept
       descriptors
   * - Same, 320 cycles (1 us) of read latency, no backpressure (``-GREAD_LATENCY=320 -GFULL_RATE=1``)
     - pass: the 16 KiB IN transfer moves in 2,339 cycles, 7.0 bytes per cycle (2.2 GB/s), while the context
       accesses and the OUT descriptor reads share the 16 reads. The RTL with four OUT descriptor places took
       2,292 cycles, measured with the testbench of that RTL. With the context requester switched off on a copy of the testbench it took
       1,704 cycles, 9.6 bytes per cycle (3.1 GB/s), before descriptors were kept.
   * - Icarus 13 on the Yosys netlist
     - pass: same packet, event, context-access and marked-word counts as Verilator (kept starts are not
       counted there)
   * - Verilator 5.052 with ``+iso``, seed 2
     - pass: 35 IN packets each with its last-of-transfer mark checked, 118 OUT packets, 139 events with the
       stamp on every transfer event of the two isochronous endpoints

With ``SERVICE_PACKETS`` at 16 the same transfer took 2,308 cycles (7.1 bytes per cycle) before descriptors
were kept, because the service moves to another endpoint and back and waited for its descriptors each time.
The default of 64 keeps a 1,024-byte-packet endpoint in one service for 64 KiB.

With one service per direction, IN and OUT at once on the x2 build at Gen 2x2 reached IN 85.2% and OUT 89.8%
of the data-valid capacity of two lanes when they were first run together. One service at a time reached IN
79.4% and OUT 54.2% in the same test.

The top-level runs below were made on the x2 build at Gen 2x2, seed 1, before and after descriptors were kept,
with ``make dv-run DV_SIM=verilator_x2 TEST=...`` and ``DV_PLUSARGS=+DMA_STATS``, which makes the checker print
the service starts and descriptor reads. The figures are the share of the PIPE data-valid capacity of two
lanes.

.. list-table::
   :header-rows: 1

   * - Test
     - Before
     - After
   * - ``test_x2_bulk_in_1m``
     - IN 89.0%, 16 service starts, 74 descriptor reads
     - IN 89.0%, 16 service starts, 15 on kept descriptors, 35 descriptor reads
   * - ``test_x2_bulk_concurrent``
     - IN 84.6%, OUT 89.9%, both 84.4%, 486 service starts, 1,471 descriptor reads
     - IN 84.6%, OUT 89.9%, both 84.4%, 1,036 service starts, 1,021 on kept descriptors, 156 descriptor
       reads

The figures do not move, because in these runs every descriptor is 32 KiB and the descriptor in progress,
held in the ring state, already covered the memory latency of the reads behind it. What changes is the
descriptor traffic on AR and ID 1. Services now end and start again about twice as often in the concurrent
run. The cause was not analysed, and the payload figures do not show it. By reasoning from the latency, a switch waited only where the
descriptors at hand held less than about 2.4 KB, the payload of one microsecond at Gen 2x2. No top-level test
runs such a workload yet.

Last, an event write answered SLVERR sets the fatal state, and a context write-back and a read are then
offered. Both must be answered with ``rsp_error`` within 2,000 cycles, and after RUN is cleared and set again
the context array must be unchanged. A second case holds four context reads open with a write-back waiting
behind them, sets the fatal state and clears RUN before the reads return. The write-back must then be
answered with ``rsp_error`` once there is room, never reach the write channel, and leave the context
memory unchanged.

Not yet covered: the rest of the fatal path, quiesce, a doorbell during a descriptor fetch, and
OUT throughput. The stream-context traffic of the top level is that of the stream tests of the testbench
chapter.
