prot
====

``lud_prot`` is the protocol layer of the SuperSpeed path. It consumes every header packet that ``lrx``
delivers, decides what happens to each data packet payload already written into ``pbuf``, and builds the
transaction packets, data packet headers and link management packets that ``ltx`` sends. It is made of
three parts on ``core_clk``:

* ``lud_prot_rx`` decodes the received header, commits or drops the DPP and keeps the expected data
  sequence number of every OUT endpoint.
* ``lud_prot_in`` runs the IN bursts. It keeps the host's burst window for every IN endpoint, moves the
  ``pbuf`` send cursor and frees acknowledged packets.
* ``lud_prot_resp`` holds the response owed to every endpoint and builds the TPs and LMPs.
* ``lud_prot_iso`` keeps the bus interval counter from the ITPs, places the service interval boundaries, and
  holds low-power entry after a PING. Its isochronous interval flags and waiting events are kept by
  ``lud_iso_events`` in ``rtl/common``, which ``hs`` uses for USB 2.0 as well.

Two output registers, one per Tx queue, sit between these parts and ``ltx``. No path from ``lrx`` to
``prot`` ever waits on ``ltx`` credits or on memory.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``clk``, ``rst``
     -
     - Gated ``core_clk`` and ``core_rst``.
   * - ``link``
     - ``lud_link_ctl_if.prot``
     - ``u0``, ``polling_entry``, ``hot_reset`` and ``speed``.
   * - ``hdr_rx``
     - ``lud_hdr_rx_if.prot``
     - Received headers in sequence order, with the DPP handle, CRC-32 result and end status.
   * - ``hdr_tx``
     - ``lud_hdr_tx_if.prot``
     - Headers to send. Index 0 is the Type 1 queue and index 1 the Type 2 queue. An offered header stays
       until ``ltx`` takes it, except on a USB reset: in the cycle after ``link.hot_reset``,
       ``link.warm_reset`` or ``link.disconnect`` rises, ``prot`` clears both queues without a take, and it
       offers nothing until the reset event has been taken. ``ltx`` is out of U0 then and takes nothing.
   * - ``pbuf``
     - ``lud_pbuf_prot_if.prot``
     - IN send cursor, acknowledgement, rewind and flush. OUT commit, drop and the discard of a CLEAR_HALT.
   * - ``iso_end``
     - ``lud_iso_end_if.prot``
     - To ``dma``, each registered: every OUT commit with its first page and CLEAR_HALT discard, the end of an isochronous OUT
       transfer whose DPH with LPF came alone, and the OUT service interval boundaries (see Isochronous
       OUT).
   * - ``pbuf_status``
     - ``lud_pbuf_status_if.user``
     - ``in_ready`` and ``out_space`` per endpoint number.
   * - ``ep``
     - ``lud_prot_ep_if.prot``
     - Endpoint enable and halt from ``epsch``, software pulses, setup events and stream selections to
       ``epsch``, the current stream of each endpoint and the stream flush from ``epsch``.
   * - ``event_out``
     - ``lud_event_if.source``
     - The reset event (``EVT_RESET``). Setup and completion events are written by ``dma``.
   * - ``csr``
     - ``lud_csr_if.prot``
     - ``dev_addr`` and ``ep_cfg``. The notification from DEV_NOTIFY (``notify``, ``notify_type``,
       ``notify_data``) and its state back to ``csr`` (``notify_busy``, ``notify_sent``, see :doc:`csr`).
   * - ``pmu``
     - ``lud_pmu_if.prot``
     - ``prot_busy``.

Header packet Types
-------------------

At Gen 2 a header packet belongs to one of two traffic classes, each with its own credits (USB 3.2 sections
7.2.2.2 and 8.10.4). ``hdr_type_of`` in ``lud_pkg`` derives the class from the header alone, using the Type
field and, for a DP, the Transfer Type field.

.. list-table::
   :header-rows: 1

   * - Header packet
     - Type field
     - Class at Gen 2
     - Queue
     - USB 3.2 section
   * - Link Management Packet
     - 00000b
     - Type 1
     - 0
     - 8.4
   * - Transaction Packet
     - 00100b
     - Type 1
     - 0
     - 8.5
   * - Data Packet, control or bulk endpoint
     - 01000b
     - Type 2
     - 1
     - 8.6
   * - Data Packet, interrupt or isochronous endpoint
     - 01000b
     - Type 1
     - 0
     - 8.6
   * - Isochronous Timestamp Packet
     - 01100b
     - Type 1
     - (never sent by a device)
     - 8.7

At Gen 1 there are no classes. Every header then goes through queue 0, so ``ltx`` sends them from its single
pool in the order ``prot`` produced them.

Within queue 0 a pending TP or LMP is loaded ahead of a periodic DPH, as USB 3.2 section 8.10.4 requires.

Header fields
-------------

Fields are placed in ``hdr_t`` (bits 95:0, DWORD 0 in bits 31:0) as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Packets
   * - Type
     - 4:0
     - all
   * - Route String
     - 24:5
     - TP, DP (always 0 upstream)
   * - Device Address
     - 31:25
     - TP, DP
   * - LMP Subtype
     - 8:5
     - LMP
   * - Link Speed or Response Code
     - 15:9
     - LMP
   * - Num HP Buffers, Upstream capable
     - 39:32, 49
     - Port Capability LMP
   * - TP Subtype
     - 35:32
     - TP
   * - Notification Type, notification data
     - 39:36, 63:40
     - DEV_NOTIFICATION TP
   * - Data sequence number
     - 36:32 (DP), 57:53 (TP)
     - DP, ACK TP
   * - Retry Data Packet, End of Burst
     - 38
     - ACK TP, DP
   * - Direction
     - 39
     - TP, DP
   * - Endpoint Number
     - 43:40
     - TP, DP
   * - Transfer Type
     - 46:44
     - ACK TP and DP at Gen 2
   * - Host Error, Setup
     - 47
     - ACK TP, DP
   * - NumP
     - 52:48
     - ACK TP, ERDY TP
   * - Data Length
     - 63:48
     - DP
   * - Stream ID
     - 79:64
     - ACK TP, ERDY TP, DP
   * - Packets Pending
     - 91
     - set by the host only

The Transfer Type codes are control 100b, isochronous 101b, bulk 110b and interrupt 111b. A control
endpoint sends its TPs and DPs with Direction 0.

Receiving headers
-----------------

``hdr_rx.ready`` is high whenever ``prot`` is out of reset and the PING_RESPONSE queue has room, so a header
is popped in the cycle it is offered and its local credit returns at once. The queue fills only when the host
sends PINGs faster than it returns the credits for their answers. Intake then stops until a PING_RESPONSE
has left, and the held header keeps its credit, so no PING goes unanswered. For a header with a DPP, exactly one of ``out_commit`` and
``out_drop`` is asserted in that same cycle. A header addressed to another device is popped and, if it has
a DPP, dropped without an answer.

The decision for a DP addressed to the device is taken in the cycle of the pop.

.. list-table::
   :header-rows: 1

   * - Condition, first match wins
     - ``pbuf``
     - Response
   * - Endpoint disabled, or Direction 1
     - drop
     - none
   * - Endpoint halted (not a setup DP)
     - drop
     - STALL
   * - Endpoint in flow control (not a setup DP)
     - drop
     - NRDY
   * - CRC-32 bad, DPP aborted or in error, or length above ``max_packet``
     - drop
     - ACK with Retry, sequence number expected
   * - ``out_space`` is 0
     - drop
     - NRDY
   * - Setup DP on EP0 with sequence number 0 and length 8
     - commit with ``out_commit_setup``
     - ACK, sequence number 1
   * - Sequence number is the expected one
     - commit
     - ACK, sequence number expected plus 1
   * - Any other sequence number (a duplicate)
     - drop
     - ACK, sequence number expected

A committed setup DP sets the expected sequence numbers of EP0 OUT and EP0 IN to 0, clears a halt on EP0
through ``epsch`` and cancels a pending status stage.

OUT flow control
----------------

The NumP of an ACK or ERDY for an OUT endpoint is computed when the TP is built, as the smaller of
``out_space`` and ``max_burst`` plus 1. It therefore never offers a buffer that the endpoint's quota cannot
take. An ACK with NumP 0, or an NRDY, arms an ERDY. The ERDY is sent once ``out_space`` of that endpoint is
non-zero, with NumP computed the same way.

An NRDY puts the endpoint in flow control until its ERDY is loaded for sending. Meanwhile every DP of the
endpoint is dropped and answered NRDY, whatever its sequence number and whatever ``out_space`` shows. These
are the DPs that the host sent before it saw the first NRDY. Answering one of them with an ACK would replace
the ERDY that the host waits for, and the transfer would stop. A setup DP on EP0 is still taken and ends the
flow control of EP0.

CLEAR_HALT of an OUT endpoint other than EP0 (``seq_reset`` with ``seq_reset_flush``) also pulses
``pbuf.out_discard`` for the endpoint, which frees the packets it had queued before the command.

Note that ``prot`` relies on ``out_space`` reflecting a commit by the cycle after it, which ``pbuf`` must
guarantee.

IN bursts
---------

Each IN endpoint has four counters, all modulo 32: the sequence number of the next DP to send, the oldest
unacknowledged sequence number, the credits left in the host's window, and the acknowledgements not yet
passed to ``pbuf``. An ACK TP from the host with sequence number S and NumP N is handled as follows.

1. Packets from the oldest unacknowledged one up to S minus 1 are acknowledged. An ACK whose S lies outside
   the packets in flight is ignored.
2. With Retry set, the next sequence number becomes S and a rewind is queued.
3. The credits become N less the packets already sent at or after S.
4. If N is non-zero, nothing at or after S is in flight, Retry is clear, and ``in_ready`` is low, the
   endpoint answers NRDY, sets its credits to 0 and arms an ERDY. The ERDY is sent with NumP 1 once
   ``in_ready`` rises.
5. A halted endpoint answers STALL instead, and its credits drop to 0.

A host that waits on a halted endpoint is always answered STALL. An endpoint that halts while it holds
credits and has no DP in flight sends STALL without an ACK TP, in the first cycle that brings no ACK TP, and
its credits drop to 0. This is the case of a halt that falls after the host's ACK TP was accepted and before
the first DP it asked for left. With a DP in flight, the host's ACK TP for that DP is answered STALL. An
endpoint that halts in flow control sends ERDY once no DP of it is unacknowledged, and the host's next ACK TP
is answered STALL.

A scheduler picks, round robin, an endpoint with credits and ``in_ready``, drives ``in_next_ep`` and pops
the packet with ``in_next`` when ``in_next_valid`` is high. It passes over an endpoint in the cycle of one of
its ACK TPs, of its ``seq_reset`` or ``stream_flush``, and (EP0) of a setup DP, because the credits, sequence
number and cursor that these change are only updated at the end of that cycle. A CLEAR_HALT that clears
the halt as ``seq_reset`` arrives therefore sends nothing under the old sequence number. ``prot`` assumes that ``in_next_valid`` and
``in_next_handle`` show the packet at the send cursor of the endpoint on ``in_next_ep`` in the same cycle.
The DPH carries the next sequence number, the handle length and, for a stream endpoint, the packet's
stream.

End of Burst is set on a DP of ``max_packet`` bytes on a non-isochronous endpoint when the host's NumP allows
more packets than this one and ``pbuf`` has no other packet of the endpoint queued or being written
(``in_next_last``). The device then returns fewer packets than the host asked for, which is when the USB 3.2
specification requires End of Burst (Flow Control Conditions of the protocol layer). The endpoint's credits
drop to 0 and it is in flow control. An ACK TP that the host sent before it saw that DP, and that leaves a
packet after it in flight, grants nothing. The ERDY is armed as for an NRDY, is sent once ``in_ready`` rises
and no DPH of the endpoint is left in ``prot``'s Tx registers, and the host's next ACK TP reopens the burst.
An accepted ACK TP with NumP above 0 that is not held, a retry of that DP among them, ends the flow control
at once, so an ERDY armed but not yet sent is dropped rather than sent after the host has already asked.
A short DP ends the transfer and carries no End of Burst. Otherwise a burst ends on the host's NumP, or on
the NRDY that answers the next ACK when nothing is queued.

Acknowledged packets are passed to ``pbuf`` one per cycle on ``in_ack``. A rewind waits until every
acknowledgement of its endpoint has been passed, so ``in_rewind`` returns the cursor to the first
unacknowledged packet.

A flush (``in_flush``) waits the same way, and also until no DPH of the endpoint is on its way to ``ltx`` and
no ACK TP of the endpoint arrives in that cycle. It sets the oldest unacknowledged sequence number to the
next one, so the DPs already sent are no longer in flight. ``epsch`` asks for a flush with ``stream_flush``
on a stream switch and on SET_DEQ of an IN endpoint, and with ``seq_reset_flush`` on CLEAR_HALT. After a
SET_DEQ the sequence number runs on, the host's ACK TP that acknowledges the dropped DPs frees nothing, and
an ACK TP or retry for a sequence number before them lies outside the window and is ignored.

Streams
-------

A bulk endpoint with streams serves one stream at a time, the one that ``epsch`` reports as
``stream_current``, and only while ``stream_ready`` is high. The stored text of the USB 3.2 specification
that was searched gives the Stream IDs with a meaning of their own (section 8.12.1.4) and that either side
may start a stream and the device may refuse the host's choice, but not the stream state machines. The rules
below are therefore the ones taken for this design.

.. list-table::
   :header-rows: 1

   * - Stream ID
     - Meaning to the device
   * - 0000h (NoStream)
     - No stream. An ACK TP with NumP 0 and this ID only acknowledges. With NumP above 0 it is answered NRDY.
   * - 0001h to 03FFh
     - A stream, served through the context of that number in the endpoint's array.
   * - 0400h to FFFDh, FFFFh
     - Beyond the array, always refused with NRDY, and never named in an ERDY.
   * - FFFEh (Prime)
     - The host asks the device to choose. Answered NRDY, and the ERDY names the stream chosen.

On an IN endpoint an ACK TP whose Stream ID is the current stream, while that stream is ready, is handled as
in a plain bulk burst. Any other ACK TP is a stream change:

1. It acknowledges the packets before its sequence number as usual, and the sequence number of the next DP
   becomes its own, so the data sequence runs on across streams.
2. It grants nothing. With NumP above 0 and Retry clear it is answered NRDY, which arms an ERDY.
3. A Stream ID from 1 to 1,023 is reported to ``epsch`` on ``stream_switch``. ``epsch`` stops the endpoint's
   prefetch and, once the service has ended, pulses ``stream_flush``. The flush waits, like any flush, until
   the acknowledgements have reached ``pbuf`` and no DPH of the endpoint waits in ``prot``, and
   ``in_flushing`` shows it to ``epsch`` until then. The rewind of the old stream's ring is described in
   :doc:`epsch`.
4. The ERDY is sent once the endpoint's stream is ready and ``in_ready`` is high, with NumP 1 and the Stream ID
   of the current stream.

A short DP ends a stream. When the ACK TP that acknowledges every DP sent, the short one last, carries NumP 0,
no Retry and the current stream, the endpoint is idle and an ERDY is armed as for an NRDY. The ERDY names the
stream that is current and ready once ``in_ready`` is high, so a doorbell for another stream, which makes
``epsch`` move the endpoint to it, is followed by the ERDY that names it. The short DP was sent at the
host's request, so no ERDY is sent before the host has primed the endpoint.

An NRDY of an IN endpoint waits until no DPH of the endpoint is left in ``prot``'s DPH register or Tx
registers. DPs granted before the change are thus sent ahead of the NRDY, and the host drops them as DPs of
the old stream. A DP is sent only while the endpoint's stream is ready, and its DPH carries the stream of the
packet (``in_next_stream``). A packet of another stream at the send cursor is never sent. ``epsch`` flushes the
queue before it changes the current stream, so this is not expected to happen.

On an OUT endpoint a DP whose Stream ID is not the current stream, or whose stream is not ready, is dropped
and answered NRDY, as when ``out_space`` is 0, and the endpoint enters flow control. A Stream ID from 1 to
1,023 is reported on ``out_stream_switch``. The ERDY follows once the stream is ready and ``out_space`` is
non-zero. ACK and ERDY TPs of an endpoint with streams carry the current Stream ID. NRDY and STALL carry
Stream ID 0.

Control transfers
-----------------

Control transfers use EP0 OUT (index 0) and EP0 IN (index 16). Software sees them as follows.

.. list-table::
   :header-rows: 1

   * - Step
     - On the bus
     - In the block
     - Software
   * - Setup
     - Setup DP, then ACK with sequence number 1
     - Committed with ``out_commit_setup``. ``dma`` writes the 8 bytes as a setup event.
     - Reads the setup event.
   * - Data, OUT
     - DPs on EP0 OUT, sequence numbers from 0
     - Bulk OUT rules, burst of 1 (``max_burst`` 0)
     - Posts descriptors on EP0 OUT and rings its doorbell.
   * - Data, IN
     - ACK TPs from the host on EP0, DPs back
     - Bulk IN rules on EP0 IN
     - Posts descriptors on EP0 IN and rings its doorbell.
   * - Status
     - STATUS TP, answered with ACK, NRDY or STALL
     - NRDY until software releases the stage, then ERDY
     - Issues ``EPCMD_CTRL_STATUS`` on EP0 to accept, or ``EPCMD_HALT`` on EP0 to refuse.

The sequence numbers of EP0 OUT and EP0 IN are set to 0 only by a committed setup DP, because every data
stage starts from sequence number 0 (USB 3.2 section 8.12.2) and a halt of EP0 is cleared by the next SETUP.
A sequence reset of EP0 (``EPCMD_CLEAR_HALT`` or ``EPCMD_RESET_SEQ`` of either direction) keeps the numbering
of the data stage in progress and the host's window of EP0 IN. CLEAR_HALT of EP0 IN still empties the queue
as described under IN bursts, so the DPs already sent are no longer in flight and software posts the rest of
the stage again. A driver may issue CLEAR_HALT of EP0 inside a control transfer, for instance for the host's
CLEAR_FEATURE(ENDPOINT_HALT) of EP0.

The device address is the ``dev_addr`` field from ``csr``. After SET_ADDRESS, software writes the new address
once the status stage has completed, because the status ACK must still carry the old address.

Link management
---------------

After every U0 entry that follows Polling, ``prot`` sends a Port Capability LMP with Link Speed 1 (5 Gb/s),
4 header packet buffers and the upstream capability bit. A Port Configuration LMP is answered with a Port
Configuration Response. The response code is 1 (accepted), except at Gen 1 when the Link Speed field is not
1, where it is 2 (rejected).

The Set Link Function and U2 Inactivity Timeout LMPs have no answer. They reach ``lfc`` and ``ltssm``
through ``lud_link_ctl_if`` two cycles after the pop.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``force_link_pm_accept``
     - Level. Loaded from the Force_LinkPM_Accept bit (bit 1 of the Link Function field) of every Set Link
       Function LMP, and cleared by a core reset or a USB reset.
   * - ``u2_timeout_valid``
     - One-cycle pulse for each U2 Inactivity Timeout LMP.
   * - ``u2_timeout``
     - The LMP's U2 Inactivity Timeout field, valid with ``u2_timeout_valid``.

Responses
---------

``lud_prot_resp`` keeps one slot for each of the 32 endpoints, one for the control status stage, one for
PING_RESPONSE, one each for the two LMPs and one for a device notification from ``csr`` (DEV_NOTIFY in the
register chapter). A new response for a slot replaces an older one that has not
been sent, which is correct because an ACK's sequence number is cumulative. The Retry bit is not, so an
unsent ACK with Retry that is replaced by an ACK with the same sequence number keeps its Retry. This is
how the DPs that follow a damaged one in a burst are answered before the first answer has left. The PING_RESPONSE slot is the
exception, because every PING is answered. It holds a queue of 8 owed responses, each naming its PING's
endpoint, sent in arrival order. Slots are served round robin into the Type 1 register. The state is
bounded, so a burst of received headers can never overflow it.

Device notifications
--------------------

Software asks for a DEV_NOTIFICATION transaction packet (USB 3.2, section 8.5.6) by writing DEV_NOTIFY.
``csr`` checks the write against the rules below in the cycle of the access and answers a refused write with
``apb_pslverr``. An accepted write is held in the notification slot of ``lud_prot_resp`` until the link is in
U0 and the packet has been taken into the Type 1 Tx Header Buffer of ``ltx``. DEV_NOTIFY.PENDING reads 1 for
that whole time, and DEV_NOTIFY.RESULT says whether the packet is waiting for the link or was refused or
dropped. The register fields and the RESULT codes are given in :doc:`../interface_registers`.

The packet passes from the notification slot through the offer register of ``lud_prot_resp`` to the Type 1
register of ``prot``, and each stage marks it as the notification. ``notify_busy`` is high while any stage
holds it, and ``notify_sent`` pulses when ``ltx`` takes it. ``ltx`` takes headers only in U0, so a packet
accepted in U1 or U2 keeps the data units busy, which makes ``pmu`` raise ``wake_req`` until the link is back.
The checks of a write are made in ``csr`` (``lud_csr_notify``), because a refusal must be given in the same
APB access.

Three notification types are sent. The packet carries the device address, subtype DEV_NOTIFICATION, the type
in bits [7:4] of its second double word and the type's own field taken from DEV_NOTIFY.DATA. Every other bit
of the packet is zero, whatever DATA holds there.

.. list-table::
   :header-rows: 1

   * - TYPE
     - Notification
     - Field sent
     - Bits of the second double word
   * - 1
     - Function Wake
     - DATA[7:0], the first interface of the function
     - [15:8]
   * - 2
     - Latency Tolerance Message
     - DATA[11:0], the BELT value in [9:0] and its scale in [11:10]
     - [19:8]
   * - 3
     - Bus Interval Adjustment Message
     - DATA[23:8], the adjustment as a signed number
     - [31:16]

Two registers reflect what the host has enabled with standard requests, which software handles. Software
sets bit *n* of FUNC_REMOTE_WAKE when the host sends SetFeature(FUNCTION_SUSPEND) to interface *n* with Function
Remote Wake Enabled set, and clears it when that bit is clear. It sets DEV_FEATURE.LTM_ENABLE on
SetFeature(LTM_ENABLE) and clears it on ClearFeature(LTM_ENABLE). A USB reset (Hot Reset, Warm Reset, a
disconnect or a USB 2.0 bus reset) clears both, because the host must enable them again after it (USB 3.2,
section 9.4.5 for LTM Enable).

Rules
^^^^^

Each rule is enforced by the hardware. Where a write breaks more than one, RESULT gives the first that
applies in the order N1 to N6.

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition
     - Outcome
   * - N1
     - A write while PENDING is 1.
     - Refused. DEV_NOTIFY is unchanged, RESULT included, and the packet already pending is not affected.
   * - N2
     - TYPE is not 1, 2 or 3. Host Role Request, Sublink Speed and the reserved types are not sent.
     - Refused, RESULT 4.
   * - N3
     - The link is not in U0, U1, U2, U3 or Recovery (STATUS.LINK_STATE 8 to 14). This covers SS.Disabled,
       and so every USB 2.0 connection, Rx.Detect, Polling, Hot Reset, Loopback and Compliance.
     - Refused, RESULT 5.
   * - N4
     - The link is in U3 and TYPE is 2 or 3. Only a Function Wake may be written in U3.
     - Refused, RESULT 5.
   * - N5
     - TYPE is 1 and FUNC_REMOTE_WAKE has no bit set for the interface in DATA[7:0]. An interface of 32 or
       more has no bit and is always refused. TYPE is 2 and DEV_FEATURE.LTM_ENABLE is 0.
     - Refused, RESULT 6.
   * - N6
     - TYPE is 2 and the BELT is below 125 µs: the scale in DATA[11:10] is 0 (reserved), or it is 1
       (1,024 ns) with a value below 123, or 2 (32,768 ns) with a value below 4, or 3 (1,048,576 ns) with a
       value of 0.
     - Refused, RESULT 7.
   * - N7
     - An accepted write with the link in U0.
     - PENDING 1 and RESULT 1 until the packet is taken by ``ltx``, which is after any responses that
       ``prot`` already owes. Then PENDING 0 and RESULT 0. Exactly one packet is sent.
   * - N8
     - An accepted write with the link in U1 or U2.
     - The device starts a U1 or U2 exit at once, as for a doorbell (see :doc:`pmu`), and sends the packet
       once the link is in U0. PENDING is 1, and RESULT reads 2 until the link is in U0 and 1 after that.
   * - N9
     - An accepted write with the link in Recovery.
     - Held until the link is in U0, with RESULT 2, then as N7.
   * - N10
     - An accepted Function Wake with the link in U3, which software can write only while the switchable
       domain is powered (during U3 entry, or after a wake has powered it up).
     - This is the remote-wake path. ``csr`` raises ``csr_remote_wake`` to ``pmu``, which keeps the domain
       powered and raises ``wake_req``, so ``ltssm`` sends the U3 wake LFPS. The packet is sent once the link
       is in U0, with RESULT 2 until then.
   * - N11
     - The host sends LGO_U1, LGO_U2 or LGO_U3, or the link enters Recovery, while a packet is pending.
     - LGO_U1 and LGO_U2 are refused with LXU, because a pending packet counts as work for ``lfc``, unless
       Force_LinkPM_Accept or CTRL.FORCE_LPM_ACCEPT is set. If the link does enter U1 or U2 it is brought
       back as in N8. In U3 and Recovery the packet stays pending with RESULT 2. A pending Function Wake in
       U3 wakes the link as in N10. A pending Latency Tolerance or Bus Interval Adjustment Message does not
       wake it, and it leaves after the next U3 exit.
   * - N12
     - A USB reset while a packet is pending, or a write accepted while ``prot`` still holds the last USB
       reset (from the start of the reset until its reset event has been taken by ``dma``).
     - The packet is discarded without being sent. PENDING 0, RESULT 3.

A refused write leaves TYPE and DATA unchanged. RESULT keeps the code of the last refusal, drop or send
until the next write. ``core_rst`` returns DEV_NOTIFY, FUNC_REMOTE_WAKE and DEV_FEATURE to 0. While the
switchable domain is powered down in U3 every APB access is refused by the always-on logic and RESULT is not
changed (see :doc:`pmu`).

Choices where the stored text is silent
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The text of the USB 3.2 specification available to this project gives the notification types and their
fields in section 8.5.6, but not every rule about when a device may send them. The following are design
choices, to be checked against the specification.

* The BELT encoding and its minimum of 125 µs (N6) were not found in the stored text. The scale codes used
  are 1,024 ns, 32,768 ns and 1,048,576 ns for 1 to 3, with 0 reserved.
* Whether a Function Wake needs its function to be in function suspend was not found. The hardware checks
  the remote-wake enable only, so software must not ask for a Function Wake for a function that the host has
  not suspended.
* No rule for the Bus Interval Adjustment Message beyond its field was found, so it has no enable and is
  subject only to the link-state rules.
* A Function Wake that the host does not answer is not sent again by the hardware. Software writes it again
  if the function is still not resumed.
* The ``remote_wake`` input is not gated by FUNC_REMOTE_WAKE, because while the domain is off the always-on
  logic cannot read the register. The integrator raises it only when a function has been enabled for remote
  wake.

Isochronous transfers
---------------------

An endpoint whose EP_CFG.TYPE is isochronous follows USB 3.2 section 8.12.6 instead of the bulk rules, at
Gen 1 and at Gen 2 on both builds. At Gen 2 its DPs carry Transfer Type 101b and go through the Type 1 queue.
At Gen 1 the DPH has no Transfer Type field (those bits are sent as 0), and its DPs share queue 0 and the one
credit pool with every other header. The device never sends NRDY, ERDY or STALL for it, never answers one of
its DPs with an ACK TP, and never sends one of its DPs twice at the protocol level. The link layer still
replays a DPH and its DPP after LBAD, as for any header. The stored copy of the USB 3.2 text that was searched
did not contain sections 8.7 and 8.12.6, so the field positions and the answers below are taken from the
published specification as this design reads it, and the points marked as taken are choices of this design.

Bus intervals and service intervals
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``lud_prot_iso`` keeps a 14-bit bus interval counter and a phase counter of ``core_clk`` cycles. A bus
interval is 125 us at every SuperSpeed rate, which is 40,000 cycles at 320 MHz, and the ITP has the same
format at Gen 1 and Gen 2, so the timing below does not depend on the rate. The phase counter wraps at
40,000 and the bus interval counter then advances by one, modulo 16,384. Every ITP loads both: the counter
from the ITP's Bus Interval Counter field, and the phase from its Delta field, which gives the time from the
start of the bus interval to the ITP in units of 8 high-speed bit times (16.67 ns). The phase is loaded with Delta times 341/64 (5.33
cycles per unit, 0.1% low), clamped to 39,999. An ITP that gives the counter a new value is a boundary too,
because the ITP of a new bus interval can arrive just before the device's own count reaches it, and the
interval that ended must still be judged. The delay of the ITP through the link is not measured, so the
device's bus interval boundaries lag the host's by that delay (under 1 us in the tests).

The counter is synchronized (ISO_TIME.VALID) from the first ITP after a USB reset until the link leaves U0.
``prot``'s clock is gated in U1, U2 and U3, so the counter stops there and runs free from the last ITP until the
next one after the return to U0. Events carry VALID with the interval, and OUT intervals are judged only while
it is set. An ITP is taken in any state of the device, addressed or not, and has no answer.

.. list-table::
   :header-rows: 1

   * - ITP field
     - Bits of ``hdr_t``
     - Use
   * - Bus Interval Counter
     - 18:5
     - Loaded into the counter, shown in ISO_ITP
   * - Delta
     - 31:19
     - Loads the phase, shown in ISO_ITP
   * - Bus Interval Adjustment Control
     - 45:32
     - Shown in ISO_ITP_INFO only

The service interval of an endpoint is 2^(INTERVAL-1) bus intervals, with INTERVAL from ISO_CFG (0 is taken as
1, and 17 to 31 as 16). Service intervals start where the counter modulo 2^(INTERVAL-1) is 0, so an event names
the first bus interval of its service interval (the counter with its low INTERVAL-1 bits cleared). The counter
has 14 bits, so INTERVAL 16 (4.096 s) has a boundary every 16,384 bus intervals, as 15 has.

An isochronous endpoint is started from its doorbell until STOP, a halt, a USB reset or the clearing of
EP_CFG.ENABLE, that is while it is enabled and EP_STATUS shows neither STOPPED nor HALTED. RUNNING clears when
its ring runs empty between intervals, and that does not matter here. Only a started endpoint raises interval
events.

Isochronous IN
^^^^^^^^^^^^^^

The host asks for data with an ACK TP carrying the sequence number S of the first DP it wants and NumP. An
isochronous IN endpoint sends at most MAX_BURST + 1 DPs for one ACK TP, whatever its NumP, and at most
(MAX_BURST + 1) x (MULT + 1) DPs in one service interval, with MAX_BURST from EP_CFG and MULT from ISO_CFG
(3 is taken as 2). ``lud_prot_in`` keeps for each IN endpoint the count of DPs still allowed in the current
interval and a finished flag.

An ACK TP with S equal to 0 starts a new interval when the endpoint has finished, or when one of its service
interval boundaries has passed since the last start. Starting loads the count with (MAX_BURST + 1) x
(MULT + 1) and clears the finished flag. The ACK TP is then answered as follows.

.. list-table::
   :header-rows: 1

   * - Case, first match wins
     - Answer
     - Event
   * - Endpoint disabled, or NumP 0
     - none
     - none
   * - Endpoint halted
     - One zero-length DP with sequence number S and LPF set
     - none
   * - Endpoint finished, and no new interval started
     - One zero-length DP with sequence number S and LPF set
     - none
   * - No whole packet of the endpoint queued in ``pbuf`` (``in_ready`` low)
     - One zero-length DP with sequence number S and LPF set
     - Missed interval (``CC_ISO_MISSED``, NO_DATA), if the endpoint is started
   * - Otherwise
     - Up to min(NumP, MAX_BURST + 1, count) DPs with sequence numbers S, S+1 and so on, modulo 32, each
       taking one from the count
     - none

The device sends the DPs as their packets become whole, so a burst can pause while ``dma`` fills ``pbuf``. A
DP carries LPF when it holds the last byte of a transfer, when it takes the last of the count, and when it is
one of the zero-length answers above. After a DP with LPF the endpoint has finished, and it sends nothing
more until a new interval starts, whatever NumP allowed. A USB reset, or the endpoint being disabled, leaves
it finished with a count of 0. LPF and End of Burst are the same bit (bit 38 of ``hdr_t``), and End of Burst
is never set on an isochronous DP. The sequence number is always the host's: every ACK TP sets the next
sequence number to S, and the Retry bit is ignored (an ACK TP with Retry is answered as a new request from
S).

The host numbers the DPs of each service interval from 0, so an ACK TP with sequence number 0 after LPF is
taken as the first request of the host's next interval, even when it arrives before the device's own
boundary because of the ITP's delay through the link. A boundary by itself sends nothing and only lets the
next ACK TP with sequence number 0 start an interval, which matters when the host stopped asking before LPF.
The limit can reach 48 DPs, more than the 32 sequence numbers, so the host's third burst of 16 also starts
at sequence number 0. That ACK TP starts nothing, because the endpoint has not finished and no boundary has
passed since the interval started.

The stored text does not give the device's answer to a request beyond the limit. This design answers every
ACK TP after LPF in the same interval, other than one with sequence number 0, with a zero-length DP with LPF
and no event, which the host already takes as the end of the interval's data (taken). A host that sends
sequence number 0 again after LPF in the same interval gets a new allowance, because the device cannot tell
that request from the next interval's first one.

Every DP sent is passed to ``pbuf`` as acknowledged once ``ltx`` has taken its DPH from the Type 1 register.
Passing it earlier would let ``pbuf`` free its pages before ``ltx`` holds them. The pages are then freed when
``ltx`` releases the header, and ``dma`` completes the descriptor. A zero-length DP
sent for an empty or halted endpoint has no packet in ``pbuf``. It reaches ``ltx`` with ``hdr_tx.no_payload``
set, so that ``ltx`` takes no page hold for it.

A DP that ``dma`` queued for a service interval is sent in the first interval in which the host asks, so an
interval that the host skips moves the data that follows it one interval later (taken).

An isochronous OUT endpoint takes every DP as it comes (see below), and MULT does not change that. The host
must send no more than (MAX_BURST + 1) x (MULT + 1) DPs in a service interval, and software sizes the OUT
transfer for that many packets of MAX_PACKET bytes. A DP beyond the transfer overruns it, and ``dma``
completes it with ``CC_BABBLE`` (taken: the stored text gives no device answer to such a DP, and an
isochronous OUT DP is never answered).

Isochronous OUT
^^^^^^^^^^^^^^^

An isochronous OUT DP is never answered. It is committed or dropped in the cycle of its pop.

.. list-table::
   :header-rows: 1

   * - Condition, first match wins
     - ``pbuf``
     - Interval flag
   * - Endpoint disabled, Direction 1, or another device
     - drop
     - none
   * - Endpoint halted
     - drop
     - none
   * - CRC-32 bad, DPP aborted or in error, or length above MAX_PACKET
     - drop, or an end mark (below)
     - BAD_DPP
   * - ``out_space`` is 0
     - drop, or an end mark (below)
     - NO_SPACE
   * - Otherwise, whatever its sequence number
     - commit, with ``out_commit_setup`` equal to the DP's LPF
     - the interval has data

The sequence number of an isochronous OUT DP is not checked (taken). The host numbers the DPs of each service
interval from 0, and ``lrx`` delivers them in order, so they are committed in the host's order. A committed DP
with LPF set is marked in ``pbuf`` through ``out_commit_setup`` (on EP0 that bit means a setup DP, and EP0 is
never isochronous), and ``dma`` ends the OUT transfer with it (see :doc:`dma`).

A transfer must end with its interval even when the DP with LPF is lost, or the next interval's data would
land in the same descriptor. ``lud_prot_rx`` keeps an open flag for each OUT endpoint, set by a committed
DP of MAX_PACKET bytes without LPF and cleared by any other commit, by a USB reset and while the endpoint is
disabled or halted. A DP with LPF that is dropped as BAD_DPP or NO_SPACE while the flag is set is committed
instead as an end mark, with ``out_commit_setup`` set and ``out_commit_handle.length`` 0. ``pbuf`` queues its
pages as for any commit and hands the packet to ``dma`` with a length of 0 (see :doc:`pbuf`), so ``dma`` ends
the transfer with it, writes none of its bytes and frees its pages. The drop still sets its interval flag, so the interval's
``EVT_ISO`` event reports the lost data. An end mark for a NO_SPACE drop holds the DP's pages beyond the
endpoint's quota until ``dma`` frees them, at most one packet. A dropped DP with LPF and the open flag
clear is dropped as before, because no transfer is open.

A DP with LPF whose DPH ``lrx`` took alone (``dpp_stored`` low) has no page to carry the end mark, and it
neither commits nor drops. When the open flag is set, ``lud_prot_rx`` clears it and sends the end to ``dma``
on ``iso_end.lost_last`` instead, with the endpoint in ``iso_end.lost_last_ep``. The end falls after every
packet that the endpoint committed before the DPH, and the open flag ensures that there is one since the
endpoint's last end. ``dma`` keeps every such end in its place by the commits, which ``prot`` reports on
``iso_end.commit`` with the packet's first page on ``iso_end.commit_page``, together with the CLEAR_HALT
discards on ``iso_end.discard``. It ends the transfer at the endpoint's next service interval boundary, which ``lud_prot_iso`` reports on
``iso_end.boundary``, or sooner when a later DP of the endpoint is committed (see :doc:`dma`). Every later
DP of the endpoint is committed or dropped by the table above, so the next interval's data is written whole
however far ``dma`` is behind. The interval's ``EVT_ISO`` event reports the lost DP as BAD_DPP. All
``iso_end`` outputs are registered. ``pmu.prot_busy`` is high while one of the pulses is on ``iso_end`` and
at a boundary of an endpoint whose end waits for one (``iso_end.waiting`` from ``dma``), so that a gated
``dma`` is clocked to take them.

Each OUT endpoint has two sets of interval flags (data, BAD_DPP, NO_SPACE), one for the current service
interval and one for the next. A DP counts towards the current interval until a DP with LPF has been taken in
it (good or bad), and towards the next interval after that, because the device's boundary lags the host's. At
each of the endpoint's service interval boundaries the current flags are judged, the next flags become the
current ones, and the next flags clear. The judgement raises one event for the interval when all of these
hold: ISO_TIME.VALID is 1, the endpoint is started, and it has received a DP since it was last started.

.. list-table::
   :header-rows: 1

   * - Interval flags at the boundary
     - Event
   * - Data, no drop
     - none
   * - Data and at least one drop
     - ``CC_ISO_ERROR`` with the drop flags
   * - No data
     - ``CC_ISO_MISSED`` with NO_DATA and the drop flags

Isochronous events
^^^^^^^^^^^^^^^^^^

``prot`` raises an isochronous event (type ``EVT_ISO``) on ``event_out``, whose format is given in
:doc:`../interface_memory`. The interval flags of the OUT endpoints and the waiting events are kept by
``lud_iso_events``, a module shared with ``hs``. The unit that instantiates it supplies the service interval
boundaries of its OUT endpoints, which of them are judged, the bus interval that each event names, and the
VALID bit. ``lud_iso_events`` keeps the two flag sets of each OUT endpoint described above (``hs`` never
closes the current set, because USB 2.0 has no LPF) and raises the events of the two tables above.

Each endpoint holds at most one event waiting for ``dma``. An interval that ends with an event while the
endpoint's previous event still waits raises none (taken), which happens only when the event ring has been
full for a whole service interval. Waiting events are offered in round robin over the 32 endpoint indexes,
one at a time through a register that holds the offered event until ``dma`` takes it. In ``prot`` the reset
event goes first, then a link change, then the isochronous event. A USB reset drops every isochronous event
of ``prot``, waiting or offered, because it resets ``prot``.

PING
^^^^

Every PING TP addressed to the device is answered with one PING_RESPONSE that carries the PING's endpoint number
and direction (USB 3.2 sections 8.5.7 and 8.5.8). A PING also holds ``pmu.prot_busy`` high, so the device starts
no U1 or U2 entry (and refuses the host's LGO_U1 and LGO_U2 with LXU) until the end of the endpoint's next
service interval: the hold ends at the second service interval boundary of the PING's endpoint after the PING,
counted with the free-running bus interval counter. A later PING replaces the hold with its own.

Reset
-----

``prot`` returns to its reset state on ``core_rst`` and on every USB reset it hears from ``ltssm``: one cycle
later and for as long as ``hot_reset`` is high, and for one cycle after a ``warm_reset`` pulse or a
``disconnect`` pulse. A ``warm_reset`` or ``disconnect`` raises a USB reset only after the link has been in U0
since the last Warm Reset or disconnect, so a failed training attempt raises no reset, and neither do the
further Rx.Detect entries that ``ltssm`` can make while one Warm Reset lasts. Polling alone does not reset ``prot``, so sequence
numbers and owed responses survive a rate change.

In the cycle after a USB reset starts, ``prot`` presents a reset event on ``event_out``: type
``EVT_RESET``, endpoint 0, code ``CC_RESET``, length 0 and the reset kind in ``param[1:0]`` (``RESET_HOT``,
``RESET_WARM`` or ``RESET_DISCONNECT``). It holds the
event until ``dma`` takes it, which ``dma`` does only after its bus drain and the ``pbuf`` flush. Until
then the IN side, the responses and the Tx registers stay in reset, so no packet queued before the flush is
sent. The receive side leaves reset with ``hot_reset`` but pops every header and drops every DPP without
an answer while the event is held, so ``pbuf`` can reach the state its flush waits for (no received DPP
waiting). A second USB reset while the event is held raises no second event and updates its kind. In the cycle in which
a USB reset starts, ``usb_reset`` pulses to ``epsch``, which stops every enabled endpoint, so that no ring from before
the reset is served until software rings its doorbell again. ``prot_busy`` is high in that cycle, so that an
idle ``epsch`` with a gated clock is clocked and takes the pulse.

Checkers
--------

``lud_prot_chk`` is bound to ``lud_prot`` (``rtl/prot/prot_chk.f``).

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_pop_immediate``
     - An offered header is popped in the same cycle while the PING_RESPONSE queue has room, so one credit
       returns per header.
   * - ``a_ping_queue_bound``, ``a_ping_no_overflow``, ``a_ping_no_underflow``
     - The PING_RESPONSE queue holds at most 8 entries and is never pushed when full or popped when empty.
   * - ``a_lost_last_alone``
     - ``iso_end.lost_last`` follows only a popped DPH whose DPP was not stored, which neither committed nor
       dropped, and never comes with a commit report.
   * - ``a_dp_disposed``, ``a_dispose_needs_pop``
     - Each popped DP whose DPP is stored (``dpp_stored``) gets exactly one commit or drop, and nothing else
       does. A DPH that ``lrx`` took alone is answered with a retry and leaves ``pbuf`` untouched.
   * - ``a_setup_on_ep0``
     - A setup commit is only on EP0. On an isochronous endpoint the same mark is the LPF.
   * - ``a_no_payload_type1``, ``a_no_payload_zero``
     - A DPH without a packet in ``pbuf`` is a zero-length DP with LPF, and only on the Type 1 queue.
   * - ``a_tx_hold``
     - A header offered to ``ltx`` stays stable until taken.
   * - ``a_type1_queue``, ``a_type2_queue``
     - At Gen 2 each queue carries only its own class.
   * - ``a_next_valid``
     - The send cursor only moves onto a whole packet.
   * - ``a_rewind_flush_apart``
     - Rewind and flush never hit the same endpoint in one cycle.
   * - ``a_credit_bound``
     - IN credits never exceed 16.
   * - ``a_iso_left_bound``, ``a_iso_quiet_finished``, ``a_iso_lpf_at_limit``
     - The allowance of an isochronous IN interval stays within 48, no DP with data leaves a finished
       endpoint or one with no allowance, and the DP that takes the last of the allowance carries LPF.
   * - ``a_flush_no_dph``
     - A flush never hits an endpoint whose DPH is still on its way to ``ltx``.
   * - ``a_reset_event_hold``
     - The reset event is stable until taken.
   * - ``a_send_held``, ``a_restart_at_zero``
     - No DP leaves an IN endpoint in the cycle of its ``seq_reset``, ``stream_flush`` or (EP0) setup DP, and
       the first DP after a sequence reset, or on EP0 after a setup DP, has sequence number 0.
   * - ``a_ep0_seq_kept``
     - A sequence reset of EP0 IN leaves its next sequence number unchanged.
   * - ``a_retry_kept``
     - An unsent ACK with Retry is never replaced by an ACK of the same sequence number without it.
   * - ``a_erdy_after_prime``
     - An IN endpoint with streams sends no ERDY before the host has sent it an ACK TP with NumP above 0.

``lud_iso_events_chk`` is bound to every ``lud_iso_events`` (``rtl/common/common_chk.f``).

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_event_hold``, ``a_event_type``
     - The offered event is stable until taken and is always an ``EVT_ISO`` event.
   * - ``a_take_waiting``, ``a_take_frees``
     - Only a waiting endpoint is offered, and the offer frees its slot unless a new event takes it.
   * - ``a_waiting_kept``
     - A waiting event leaves only through an offer, a clear or a reset.

Verification
------------

``dv/prot/tb_prot.sv`` drives ``lud_prot`` through a flat harness with the host's LMPs, TPs and DPs and
checks every header ``prot`` returns against a header model written in the testbench, together with the
commit and drop of each DPP and the ``pbuf`` acknowledgements. It covers the LMP exchange, the Set Link Function and U2 Inactivity Timeout LMPs, bulk OUT (good,
duplicate, corrupted, no space, ERDY), a halted endpoint, bulk IN (burst, continuation, NRDY, ERDY, retry),
a control transfer with no data stage, PING, a packet for another device, Hot Reset with its reset event
(presented once, held until taken, a DP dropped unanswered meanwhile), Warm Reset and disconnect with their
reset kinds, no reset for a disconnect before U0, an OUT and an IN endpoint that halt while the host waits
for their ERDY, and a Gen 1 data packet. With the Type 1 queue held, a damaged OUT DP followed by two more
must be answered with an ACK that keeps Retry. A queue flush after two DPs were sent must let the sequence
run on and free no later packet on the host's acknowledgement of the dropped ones. An IN endpoint halted
with credits left must send nothing in the cycle its halt clears with ``seq_reset``, and its next DP must
have sequence number 0. An IN endpoint that halts in the cycle after the host's ACK TP was accepted must send
exactly one STALL of its own, and the host's next ACK TP must get one more. In a control read and a control write, CLEAR_HALT and RESET_SEQ of EP0 inside the
data stage must leave its numbering, and CLEAR_HALT of EP0 IN must still empty its queue. On an IN endpoint with streams, no ERDY may precede the host's prime, the prime must
be answered NRDY and ERDY, and after a short DP acknowledged with NumP 0 a new current stream must bring an
ERDY that names it. The isochronous cases cover an ITP and the counter it loads, an IN burst ended by LPF
before NumP runs out, the next interval from sequence number 0, an empty and a halted IN endpoint answered with
a zero-length DP, the missed-interval event, an IN endpoint with MAX_BURST 1 and MULT 1 whose bursts are cut to
2 DPs and whose interval is cut to 4 with LPF on the fourth, an empty DP for a request beyond that limit, and
the next interval from sequence number 0 after it, OUT DPs taken whatever their sequence number and never answered,
an OUT interval with a bad DPP, OUT transfers whose DPH with LPF came alone (the end sent to ``dma`` and
nothing committed) followed by a good DP, by a damaged DP (dropped) and by a good DP behind an older packet
(each good DP committed whole), a DPH with LPF alone with no transfer open (no end sent), an OUT interval
with no DP, a DP after the host's LPF counted in the next
interval, an OUT interval ended by an ITP that arrives before the device's own wrap, PING_RESPONSE for an
isochronous endpoint and the hold that ends at the second boundary, and a bus interval counter that runs
free between ITPs and advances every 40,000 cycles. The ITPs of
these cases carry a Delta near the end of the bus interval, so each boundary comes within a few hundred
cycles. ``make -C dv/prot test`` runs it with the bound checker in Verilator from three random initial
states, and on the Yosys netlist in Icarus.

.. list-table::
   :header-rows: 1

   * - Simulator
     - Runs
     - Checks per run
     - Errors
   * - Verilator 5.052, seeds 1 to 3
     - 3
     - 527
     - 0
   * - Icarus Verilog 13
     - 1
     - 527
     - 0

Not yet built
-------------

A USB 2.0 bus reset is raised by ``hs`` and reaches ``epsch`` through the speed multiplexer, without
``prot``.
