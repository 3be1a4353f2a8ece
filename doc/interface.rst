Duitama-MSC interface specification
===================================

Duitama-MSC is a memory-side cache and coherent home agent. Hosts reach it through host ports, each a coherent message interface with four credited channels. Every request is routed by its line address to one slice. The slice orders requests to each line, keeps the cache and the directory of host-held lines, snoops hosts, and reads and writes memory through AXI4 memory ports. Hosts are grouped into classes, each with its own cache way mask and memory bandwidth limit. Configuration, the error log and the counters sit on APB.

This document says what is seen at the ports and registers. It is written so that the block can be verified from it without the RTL. Where two requests can meet on one line or one resource, it gives the outcome, or says that the order is free.

Parameters
----------

The block is one parameterized design. The shipped configuration holds these builds, each chosen by one define at compile time.

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - large (default)
     - small (``DMSC_BUILD_SMALL``)
   * - ``HOSTS``
     - 2 to 64
     - 16
     - 4
   * - ``POINTERS`` per directory entry
     - 1 to 8
     - 4
     - 4
   * - ``SLICES``
     - 1 to 16
     - 8
     - 2
   * - ``CACHE_WAYS`` x ``CACHE_SETS`` per slice
     - 4 to 16 ways
     - 16 x 4096 (4 MiB)
     - 8 x 2048 (1 MiB)
   * - ``DIR_WAYS`` x ``DIR_SETS`` per slice
     - 4 to 16 ways
     - 8 x 4096 (32K entries)
     - 8 x 1024 (8K entries)
   * - ``TAG_BANKS`` per slice
     - a power of two, at most ``CACHE_SETS`` and ``DIR_SETS``
     - 8
     - 4
   * - ``TRACKERS`` per slice
     - 16 to 256
     - 128
     - 64
   * - ``MEM_PORTS``
     - 1 to 16
     - 8
     - 2
   * - ``CLASSES``
     - 1 to 16
     - 16
     - 4

The corner builds are ``DMSC_BUILD_WIDE`` (64 hosts, one pointer), ``DMSC_BUILD_FULLMAP`` (8 hosts, 8 pointers), ``DMSC_BUILD_ONESLICE``, ``DMSC_BUILD_MANYSLICE`` (16 slices, 16 memory ports) and ``DMSC_BUILD_ODDWAYS`` (12 cache ways, 6 directory ways). ``DMSC_BUILD_PNR`` is the small build with 64 KiB of cache and a directory of 512 entries per slice, for layout. The values of every build are in ``rtl/dmsc_config.vh``.

When ``POINTERS`` is at or above ``HOSTS``, a directory entry holds a sharer bit per host and never enters broadcast mode.

A line is 64 bytes. Addresses are 48-bit byte addresses, and every message carries the 42-bit line address (byte address bits 47 to 6).

Clock and reset
---------------

One clock ``clk`` runs the whole block, APB included. One synchronous reset ``rst``, active high, resets every control register. RAM contents are not reset.

While ``rst`` is high, from its first cycle, and during the RAM initialization that follows it, the block accepts nothing.

* No credit pulse leaves on ``s_req_credit``, ``s_rsp_credit`` or ``s_dat_credit``. A host therefore has no credit and sends nothing. A message that arrives anyway is dropped.
* Egress credit pulses on ``m_*_credit`` are ignored while ``rst`` is high. After reset the home holds zero egress credits.
* ``s_apb_pready`` is low while ``rst`` is high. APB is served from the first cycle after reset, during RAM initialization too.
* AXI outputs are idle, with ``m_axi_bready`` and ``m_axi_rready`` low. The memory controllers share the block's reset, as AXI requires of both ends of a link, so no read data or write response for a request issued before the reset is returned after it. A write whose data was accepted before the reset may or may not have reached memory.
* A message on ``m_snp``, ``m_rsp`` or ``m_dat`` can still leave in the first cycle of ``rst``. The host, reset with the block, drops it. From the second cycle of ``rst`` these channels are idle.

After ``rst`` falls, every slice writes each tag and directory set invalid, one set of each of its ``TAG_BANKS`` tag banks per cycle. Initialization therefore takes I = max(``CACHE_SETS``, ``DIR_SETS``) / ``TAG_BANKS`` cycles: 512 on the large and small builds, 32 on the layout build, 64 on ``WIDE``, 128 on ``FULLMAP``, ``ONESLICE`` and ``ODDWAYS``, and 32 on ``MANYSLICE``. Counting the first cycle with ``rst`` low as cycle 0, the ``STATUS`` register shows ``init done`` from cycle I. From cycle I + 1 each host port returns its initial ingress credits, one pulse per cycle per channel (``REQ_CREDITS``, ``RSP_CREDITS`` and ``DAT_CREDITS``, 8 each). A request sent in the cycle after its first credit pulse is accepted normally.

The host returns its initial egress credits after reset, one pulse per cycle per channel, and the home may send from the cycle after the first pulse. A host holds at most ``EGRESS_CREDIT_MAX`` (32) egress credits per channel.

A reset in mid-traffic drops every transaction in flight, at the host ports and in memory. Host models reset their state with the block.

Ports
-----

``H`` is ``HOSTS`` and ``M`` is ``MEM_PORTS``. Host ``h`` uses bit ``h`` of each one-bit vector and the ``h``-th message slice of each message vector. Memory port ``p`` likewise.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high
   * - ``s_req_valid``
     - in
     - H
     - request message valid
   * - ``s_req_msg``
     - in
     - H x 53
     - request message
   * - ``s_req_credit``
     - out
     - H
     - request credit return pulse
   * - ``s_rsp_valid``
     - in
     - H
     - host-to-home response valid
   * - ``s_rsp_msg``
     - in
     - H x 16
     - host-to-home response
   * - ``s_rsp_credit``
     - out
     - H
     - response credit return pulse
   * - ``s_dat_valid``
     - in
     - H
     - host-to-home data beat valid
   * - ``s_dat_msg``
     - in
     - H x 306
     - host-to-home data beat
   * - ``s_dat_credit``
     - out
     - H
     - data credit return pulse
   * - ``m_snp_valid``
     - out
     - H
     - snoop valid
   * - ``m_snp_msg``
     - out
     - H x 55
     - snoop message
   * - ``m_snp_credit``
     - in
     - H
     - snoop credit return pulse from the host
   * - ``m_rsp_valid``
     - out
     - H
     - home-to-host response valid
   * - ``m_rsp_msg``
     - out
     - H x 22
     - home-to-host response
   * - ``m_rsp_credit``
     - in
     - H
     - response credit return pulse from the host
   * - ``m_dat_valid``
     - out
     - H
     - home-to-host data beat valid
   * - ``m_dat_msg``
     - out
     - H x 283
     - home-to-host data beat
   * - ``m_dat_credit``
     - in
     - H
     - data credit return pulse from the host
   * - ``m_axi_aw*``
     - out/in
     - per port
     - ``awvalid``, ``awready`` (in), ``awid`` [8], ``awaddr`` [48], ``awlen`` [8], ``awsize`` [3], ``awburst`` [2]
   * - ``m_axi_w*``
     - out/in
     - per port
     - ``wvalid``, ``wready`` (in), ``wdata`` [512], ``wstrb`` [64], ``wlast``, ``wuser`` [8]
   * - ``m_axi_b*``
     - in/out
     - per port
     - ``bvalid``, ``bready`` (out), ``bid`` [8], ``bresp`` [2]
   * - ``m_axi_ar*``
     - out/in
     - per port
     - ``arvalid``, ``arready`` (in), ``arid`` [8], ``araddr`` [48], ``arlen`` [8], ``arsize`` [3], ``arburst`` [2]
   * - ``m_axi_r*``
     - in/out
     - per port
     - ``rvalid``, ``rready`` (out), ``rid`` [8], ``rdata`` [512], ``rresp`` [2], ``rlast``, ``ruser`` [8]
   * - ``s_apb_*``
     - in/out
     - 1
     - APB4 slave: ``psel``, ``penable``, ``pwrite``, ``paddr`` [12], ``pwdata`` [32], ``pstrb`` [4], ``pprot`` [3], ``pready`` (out), ``prdata`` [32] (out), ``pslverr`` (out)
   * - ``irq``
     - out
     - 1
     - interrupt, level, high while any enabled status bit is set

AXI vectors are concatenated per port in the same way as the host vectors, so port ``p`` uses ``m_axi_wdata[p*512 +: 512]``.

Channels and credits
--------------------

Each host channel is valid-only. A sender may send one message per cycle on a channel, and only while it holds a credit for that channel. Sending spends one credit. The receiver returns credits as one-cycle pulses on a separate wire, at most one per cycle.

.. list-table::
   :header-rows: 1

   * - channel
     - direction
     - messages
     - credits held by
   * - request
     - host to home
     - ReadShared, ReadOwn, ReadOnce, WriteNoSnoop, WriteBack, CleanEvict
     - host, 8 after reset
   * - response
     - host to home
     - CompAck, SnpResp
     - host, 8 after reset
   * - data
     - host to home
     - write data and snoop data beats
     - host, 8 after reset
   * - snoop
     - home to host
     - SnpInv, SnpData
     - home, as returned by the host
   * - response
     - home to host
     - WriteGrant, WbCancel, Comp, Error
     - home, as returned by the host
   * - data
     - home to host
     - read data beats
     - home, as returned by the host

The home returns an ingress credit when the message leaves its ingress queue, at most one per cycle per channel. Several requests of one host can leave for different slices in one cycle, so their credits follow one per cycle and the last can reach the host up to ``min(SLICES, REQ_CREDITS) - 1`` cycles after its request left. Snoop responses and snoop data are always taken from the ingress queue within a bounded time, because the trackers that wait for them hold their buffers already. The snoop channel has its own queue and credits in each host port and never waits behind requests or data.

Messages on one channel between one host and the home stay in order. There is no order between channels.

Message encodings
-----------------

Fields are listed from bit 0 upward. Home IDs are ``{slice[3:0], tracker[7:0]}``. The request ID (rid) is the host's own name for its request, and the home returns it unchanged.

Request, host to home (53 bits)

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 2:0
     - opcode: 0 ReadShared, 1 ReadOwn, 2 ReadOnce, 3 WriteNoSnoop, 4 WriteBack, 5 CleanEvict, 6 and 7 illegal
   * - 10:3
     - rid
   * - 52:11
     - line address

Opcode 6 is the block's internal prefetch kind (see Prefetch). It stays illegal from a host, so a host can never send a prefetch.

Snoop, home to host (55 bits)

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - opcode: 0 SnpInv, 1 SnpData
   * - 12:1
     - home ID
   * - 54:13
     - line address

Response, host to home (16 bits)

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 1:0
     - opcode: 0 CompAck, 1 SnpResp, 2 and 3 illegal
   * - 13:2
     - home ID
   * - 14
     - SnpResp final state: 0 I, 1 S (0 for CompAck)
   * - 15
     - SnpResp data follows (0 for CompAck)

Response, home to host (22 bits)

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 1:0
     - opcode: 0 WriteGrant, 1 WbCancel, 2 Comp, 3 Error
   * - 9:2
     - rid
   * - 21:10
     - home ID (the host echoes it in write data after WriteGrant)

Data, host to home (306 bits)

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 11:0
     - home ID
   * - 12
     - beat: 0 for bytes 31 to 0 of the line, 1 for bytes 63 to 32
   * - 13
     - kind: 0 write data (after WriteGrant), 1 snoop data (after SnpResp with data follows)
   * - 17:14
     - poison, one bit per 64-bit word of the beat
   * - 49:18
     - byte mask, one bit per byte of the beat (all ones for snoop data and WriteBack data)
   * - 305:50
     - data

Data, home to host (283 bits)

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - rid
   * - 19:8
     - home ID (the host echoes it in CompAck)
   * - 20
     - beat
   * - 22:21
     - granted state: 0 I (ReadOnce snapshot), 1 SC (shared clean), 2 UC (unique clean)
   * - 26:23
     - poison, one bit per 64-bit word of the beat
   * - 282:27
     - data

A line always moves as two beats. The home sends beat 0 and then beat 1 of a line, with no other data message between them on that host's data channel. A host sends the two beats of one write or snoop in either order and may interleave beats of different transactions, since each beat names its home ID and beat.

Flows
-----

Each request takes a tracker in the slice that owns its line. The tracker orders the request behind any earlier request to the same line, runs it, and completes it.

.. list-table::
   :header-rows: 1

   * - request
     - home action
     - messages to the requester
     - ends when
   * - ReadShared
     - Downgrade an exclusive owner with SnpData. Add the requester to the directory entry.
     - two read data beats, granted SC
     - the home receives CompAck
   * - ReadOwn
     - SnpInv to every other holder. The requester becomes exclusive owner.
     - two read data beats, granted UC
     - the home receives CompAck
   * - ReadOnce
     - Downgrade an exclusive owner with SnpData. No directory entry is allocated for the requester.
     - two read data beats, granted I
     - the home sends beat 1
   * - WriteNoSnoop
     - SnpInv to every holder, the requester included. Then WriteGrant. Then merge the two beats under their byte masks.
     - WriteGrant, then the host sends two write data beats
     - both beats are merged
   * - WriteBack
     - If the directory names the requester as exclusive owner, WriteGrant and the entry goes to I. Otherwise WbCancel.
     - WriteGrant, then two write data beats with full masks, or WbCancel
     - the data is written, or WbCancel is sent
   * - CleanEvict
     - Remove the requester from the entry. An entry in broadcast mode is left alone.
     - Comp
     - Comp is sent

Dirty data in a snoop response is forwarded to the requester and written into the cache as dirty before the tracker completes. When the requester's class has an empty way mask, the data is written around to memory instead, and the tracker completes once the write is in the pending-write table (see Way partitioning). A host therefore never receives a line in a dirty state, and a line that its new owner drops silently is still current in the cache or, after a write-around, in memory.

A host that dropped a clean unique line silently is still named as exclusive owner. Its next ReadShared or ReadOwn of the line sends it no snoop. A ReadOnce or WriteNoSnoop does snoop the named owner even when it is the requester, because a host may send either while it holds the line. A CleanEvict from a host that the entry does not name changes nothing, and a CleanEvict from the exclusive owner or the last sharer frees the entry. A granted WriteBack leaves the line's entry in its first pass, and its tracker covers the requester until its data has arrived, so the next request to the line is ordered after the data.

Snoop data travels on the data channel and its SnpResp on the response channel, so the data can reach the home first. The home keeps it and matches it to the response.

A read that misses the cache allocates a way allowed to its class and reads memory. A WriteNoSnoop that misses is written around to memory with the byte mask as AXI write strobes, and nothing is allocated. A WriteBack that misses allocates an allowed way for its data. Classes limit the ways that a request may allocate (see Way partitioning).

The home sends a response that opens a transaction (read data beat 0, WriteGrant, WbCancel, Comp) only after every snoop of its own transaction has been answered and any dirty data has arrived, with one exception: a ReadShared or ReadOnce whose only snoop targets are the pointers of an overflow probe is answered at once.

Snoops
------

A host answers every snoop with one SnpResp that carries the snoop's home ID. It answers from its current state and never waits for its own outstanding requests.

.. list-table::
   :header-rows: 1

   * - host state
     - SnpInv answer
     - SnpData answer
   * - I
     - I, no data
     - I, no data
   * - SC
     - I, no data
     - S or I, no data
   * - UC
     - I, no data
     - S or I, no data
   * - UD (written)
     - I, data follows
     - S or I, data follows
   * - line waiting in the writeback buffer
     - I, data follows
     - I, data follows

After a SnpResp with data follows, the host sends two snoop data beats (kind 1) with full masks and the home ID of the snoop. A host that keeps the line after SnpData holds it in SC.

Host obligations
----------------

* A host keeps at most one ReadShared, ReadOwn, WriteBack or CleanEvict outstanding per line. ReadOnce and WriteNoSnoop may be outstanding alongside them, since they do not change what the host holds.
* A host sends WriteBack only for a line it holds dirty, and CleanEvict only for a line it held clean and has dropped.
* A host answers every snoop, with data if the line is dirty, and never waits for its own requests to do so.
* A host sends CompAck for ReadShared and ReadOwn after it has received both read data beats.
* A host sends write data only after WriteGrant, using the home ID of the WriteGrant.
* A host consumes every snoop, response and data message that it gets credit for, and returns the credits.
* A clean line (SC, or UC not yet written) may be dropped silently. A dirty line leaves only by WriteBack or snoop data.

When a host breaks an obligation, the home protects the other hosts and the data it already holds.

.. list-table::
   :header-rows: 1

   * - violation
     - outcome
   * - illegal request opcode (6, 7)
     - Error response with the request's rid, protocol error logged, request dropped
   * - illegal response opcode (2, 3), or a home ID naming a slice that does not exist
     - message dropped, protocol error logged
   * - CompAck, SnpResp or data for a tracker that does not expect it from that host
     - message dropped, protocol error logged
   * - message sent without a credit
     - not detected in general, and the message may be lost. A host model must never do it
   * - WriteBack for a line the host does not own
     - WbCancel
   * - second ReadShared or ReadOwn to a line while the first is outstanding
     - both complete in order. The directory records the state of the later one

Ordering and races
------------------

The coherence order of a line is the order in which its slice orders the line's requests. Requests to one line from any hosts are ordered in the order the slice accepted them from the router, and each request completes before the next one to that line starts. At the ports, the coherence order of a line is the order of each request's first response: read data beat 0, WriteGrant, WbCancel or Comp. Every read returns the value of the last write before it in that order.

A request ends in the slice when its last message to the host leaves the slice. For ReadShared and ReadOwn that is after CompAck, and for WriteNoSnoop and a granted WriteBack it is after the write data, so the next request to the line can only answer after the host has seen the first response. ReadOnce data, WbCancel and Comp carry no acknowledgement. The first response of the next request to the line, sent to another host, can therefore reach its port before them. Only ReadOnce carries data, so the testbench checks a ReadOnce against every write whose place in the coherence order lies between the acceptance of the ReadOnce and the arrival of its last data beat, and accepts the value of any one of them, or of the last write before that interval.

The order between requests to one line from different hosts that reach the block in the same cycle, or whose ingress paths differ, is free. The testbench takes the order from the responses.

Two requests from one host to one line are ordered as the host sent them. One line always maps to one slice, and the home keeps each host's requests to one slice in the order the host sent them.

Requests from one host to lines of different slices have no order. Each slice takes the host's requests for it independently of the other slices, so a younger request for one slice can pass an older request that waits for another, and such requests can reach their slices, and complete, in any order. A host that needs one request ordered after another to a different line must wait for the first one's response before it sends the second.

.. list-table::
   :header-rows: 1

   * - meeting
     - outcome
   * - several hosts request one line
     - served one at a time in arrival order. Each ownership handoff snoops the previous owner
   * - snoop crossing a WriteBack
     - the host answers the snoop with data from its writeback buffer. The snooping request completes first and the directory no longer names the host, so the WriteBack, ordered after it, gets WbCancel and moves no data
   * - snoop crossing a CleanEvict
     - the host answers I. The CleanEvict, ordered after the snooping request, finds no pointer and gets Comp
   * - directory eviction racing a WriteBack of the victim line
     - the eviction is ordered on the victim line. If the eviction is first, the owner answers its SnpInv with data and the WriteBack gets WbCancel. If the WriteBack is first, it gets WriteGrant, and the eviction finds the entry already in I
   * - overflow probe meeting a CleanEvict
     - the probe is ordered first. The host answers I and is dropped from the entry, then its CleanEvict gets Comp
   * - request to a line whose cache set has every way of the class's mask awaiting a fill or data
     - a read is served from memory without allocating. A write waits for a way and retries
   * - request of a class whose way mask is empty
     - a read is served from memory without allocating. A WriteBack's data, and dirty snoop data for a read, are written around to memory (see Way partitioning)
   * - request to a line whose directory set has every way held by an active request
     - the directory eviction waits behind the chain of the chosen way, then the request proceeds. Evictions that wait in this way never hold every eviction tracker of the slice. A request that would take the last one repeats its lookup instead, so the chains they wait behind can always take an eviction tracker and move. No request waits forever
   * - read of a line with a memory write outstanding
     - the read waits for the write response, then reads memory
   * - two writes of one line to memory
     - at most one is outstanding. The second waits for the first write response

Directory
---------

A directory entry is I, shared (up to ``POINTERS`` host pointers, or a sharer bit per host when ``POINTERS`` is at or above ``HOSTS``), broadcast, or exclusive (one owner). Entries are allocated by ReadShared and ReadOwn. When a directory set is full, the slice chooses a victim entry and back-invalidates its hosts with SnpInv (every enabled host for a broadcast entry). Dirty data returned by a back-invalidation is written into the cache, or written around to memory when the eviction tracker's class has an empty way mask.

Adding a sharer to an entry whose pointers are all used starts an overflow probe. The read is answered at once. SnpData goes to the named hosts. Hosts that answer I are removed, and the entry goes to broadcast mode only if every named host still holds the line. In broadcast mode ReadShared and CleanEvict do not change the entry. A ReadOwn snoops every enabled host but the requester, and every other invalidation (WriteNoSnoop, eviction or maintenance) snoops every enabled host. An entry leaves broadcast mode only when an invalidation empties the line (ReadOwn, WriteNoSnoop, eviction or maintenance).

A ReadShared that finds another host as exclusive owner sends it SnpData and names both hosts. When the two do not fit in the pointers (one pointer per entry), the owner gets SnpInv instead, any dirty data it returns is forwarded to the reader and written into the cache (or around it, when the reader's class has an empty way mask), and the reader becomes the only sharer. This handoff never moves the entry to broadcast.

A stale pointer (a host that dropped a line silently) costs one snoop answered with I.

Invariants
----------

The testbench checks these on every cycle.

* At most one host holds a line in UC or UD, and then no other host holds it.
* Every host that may hold a line is named by the line's directory entry, or is a snoop target or pending pointer of an active tracker, or the entry is in broadcast mode.
* Every read returns the last write in the line's coherence order, with the poison bits of that write.
* Every accepted request completes within a bound set by the snoop and memory latencies it waits on. For a request of a regulated class the bound runs from the cycle in which the router takes it (see Bandwidth regulation). The testbench uses a cycle watchdog.
* Snoop responses and data are always taken. Credits for them are returned within a bounded time.

Errors and poison
-----------------

Each 64-bit word carries a poison bit from the host data channel through the cache and memory (``wuser`` and ``ruser`` bit ``i`` for word ``i``) to the read data. Poison is never cleared by a read. It is cleared only by a write that covers all eight bytes of that word. A write that covers part of a word merges its bytes and ORs its poison bit into the word's poison. This holds in the cache and, for a WriteNoSnoop written around it, in memory, which must merge ``wuser`` under ``wstrb`` in the same way.

The data of a poisoned word is not defined for the host, which must not use it. The block still stores and returns a known value in every such word. A word poisoned because its data never arrived (see Host removal) holds zero, and any other poisoned word holds the data that came with its poison.

.. list-table::
   :header-rows: 1

   * - event
     - outcome
     - log type
   * - single-bit error in a tag, directory entry or data word
     - corrected, the corrected entry written back, counted
     - 1, 2, 3
   * - double-bit error in a tag's state
     - the line is treated as dirty and written back
     - 5
   * - double-bit error in a directory entry's state or pointers
     - SnpInv to every enabled host, any dirty data written into the cache (or around it, when the request's class has an empty way mask), then the entry continues in I
     - 5
   * - double-bit error in an address tag
     - the entry is dropped, fatal interrupt, logged with slice, set and way
     - 4
   * - double-bit data error on a clean line
     - the line is invalidated and the read is served from memory
     - 6
   * - double-bit data error on a dirty line
     - the affected words are poisoned in the cache and in the data returned
     - 7
   * - ``rresp`` SLVERR or DECERR
     - every word of the line is returned poisoned
     - 8
   * - ``bresp`` error
     - logged with the address, error interrupt. Later reads of the line return every word poisoned until a full-line write of it succeeds or software releases the failed addresses. A full-line write by a host ends the poisoning as a successful memory write does, whether it goes into the cache or around it. Such writes are a WriteNoSnoop with every byte strobed, a granted WriteBack, and the dirty data that a host returns to a snoop, which includes the dirty data of a back-invalidation. A memory write of the line that was issued before the host's write and fails after it does not poison the line again. The failure of a later memory write of the line, that of the host's own data included, does
     - 9
   * - host protocol error
     - as in the obligations table
     - 10

A read that finds a single-bit data error, or a double-bit error in a dirty line, has the line written back into the cache before the next request to the line is served. Corrected words are written corrected, and words with a double-bit error are written poisoned. A later request does not find the error again, so each such error is logged and counted once.

A flush that writes a dirty line with a data error to memory leaves the line cached in the same way. Memory receives the corrected words and the poisoned ones, and the cached copy is written back with the same words before the next request to the line is served.

A word can take a second upset between the read that found its first error and the write back of the line. The write back reads the line again and logs the words whose error its read did not find, as one record in the same way as a read, with the line's address, cache set and way and the syndrome of the lowest word it reports. The record is type 7 when one of them is a new double-bit error in a dirty line, which is written poisoned, and type 3 when all of them are single-bit errors.

When a clean line has gained a double-bit error since its read, the write back logs the record as type 6 and counts it once in ``ERR_COUNT_UNCORRECTED``, like a read that finds the error. The line is not written back. It is invalidated, and the slice reads it once more from memory without caching it again, as it does for a read that finds the error. No poison is written for such a line and none reaches a host, since memory holds the line's data. The next request to the line misses and is served from memory, also when the line is evicted or never read again before it.

A pass through the tag pipeline reads one cache set and one directory set. When several entries of those rows have errors, the pass logs one of them and corrects only that entry. It takes an uncorrectable address tag first (a cache tag before a directory tag), then a lost tag state, then a corrected tag, then a corrected directory entry, and the lowest way among equals. The pass is then repeated, so every failing entry is logged by a pass of its own. A data record covers the whole line read by a pass, so several failing words of one line give one record.

A record of an error in a directory entry carries the entry's directory set and way. A record of an error in a tag or a data word carries the cache set and way. The way and the syndrome of a record always belong to the same entry. A tag or directory record found by a request carries the line address of that request, not of the failing entry.

Every detected error is counted in its class, also when errors of several classes, slices or ports arrive in the same cycle. The order in which such errors enter the log records is given under Error log in the register description.

A host port can find a protocol error on each of its request, response and data channels in one cycle, and one more for messages sent without a credit. It reports them in one record that holds the lowest of their causes and their number, and each of them is counted in ``ERR_COUNT_OTHER``. The record fields are given under Error log in the register description.

A slice keeps up to ``FAILED_TABLE`` (16) failed write addresses. When more writes fail, the slice sets a sticky flag and every later read it serves from memory returns every word poisoned, until software releases the failed addresses. A full-line write, by a host or to memory, does not clear the flag, because the slice no longer knows which lines failed.

Address hashes
--------------

A line's slice and memory port are chosen from its 42-bit line address ``la``. Lines are interleaved over the slices one line at a time, so a sequential stream spreads over every slice.

When ``SLICES`` is a power of two, the slice is the XOR of ``la`` cut into groups of ``log2(SLICES)`` bits from bit 0, the last group padded with zeros. With 8 slices, for example, ``slice = la[2:0] ^ la[5:3] ^ ... ^ la[38:36] ^ la[41:39]``. Every aligned run of ``SLICES`` lines, at any power-of-two stride, then takes each slice once.

For any other count, the bytes of ``la`` are folded and the fold's residue is taken.

* ``fold_byte = la[7:0] ^ la[15:8] ^ la[23:16] ^ la[31:24] ^ la[39:32] ^ {6'b0, la[41:40]}``
* ``slice = fold_byte mod SLICES``

With one slice, ``slice`` is 0.

The memory port is taken from a 16-bit fold whose bytes are swapped before scaling.

* ``fold_port = la[15:0] ^ la[31:16] ^ {6'b0, la[41:32]}``
* ``port = ({fold_port[7:0], fold_port[15:8]} * MEM_PORTS) >> 16``

Sets and tags
~~~~~~~~~~~~~

Let ``S = ceil(log2(SLICES))``, or 0 with one slice, and let ``C = log2(CACHE_SETS)``. The cache set and the directory set are taken from the bits just above the slice bits. When ``SLICES`` is a power of two, the slice hash makes the slice bits ``la[S-1:0]`` a function of the slice index and the bits above them, so the tag leaves them out. For any other slice count the tag keeps them. Let ``K = S`` for a slice count that is not a power of two and ``K = 0`` otherwise.

.. list-table::
   :header-rows: 1

   * - field
     - bits
   * - cache set
     - ``la[S+C-1:S]``
   * - cache tag
     - ``{la[41:S+C], la[K-1:0]}``, ``42 - C - S + K`` bits
   * - line address from tag ``t`` and set ``s``, ``K = S``
     - ``{t[41-C:S], s, t[S-1:0]}``
   * - line address from tag ``t`` and set ``s`` in slice ``i``, ``K = 0``
     - ``{t, s, i ^ f}``, where ``f`` is the XOR of ``{t, s}`` cut into groups of ``S`` bits from bit 0

In the large build, with 8 slices and 4096 sets, the tag is ``la[41:15]``, and slice 5 rebuilds a line as ``{t, s, 5 ^ f}`` with ``f = s[2:0] ^ s[5:3] ^ s[8:6] ^ s[11:9] ^ t[2:0] ^ ... ^ t[26:24]``. The directory set and tag follow the same rule with ``D = log2(DIR_SETS)`` in place of ``C``. Both set counts are powers of two. The walkers of the maintenance engine visit sets, and rebuild each way's line address from its set and tag by the last rows of the table.

Memory ports
------------

Each memory port is an AXI4 master with 8-bit IDs. Every transfer is one 512-bit beat (``len`` 0, ``size`` 6, ``burst`` INCR) at a line-aligned address. Reads and writes return out of order across IDs. A port has at most ``AXI_READS`` (128) reads and ``AXI_WRITES`` (128) writes outstanding, and a read or write beyond that waits for a response on its port. Write strobes are all ones except for a WriteNoSnoop written around the cache. ``wuser`` carries the poison bit of each word and ``ruser`` returns it. At most one write per line is outstanding at a time, and no read of a line is issued while a write of it is outstanding.

Maintenance
-----------

Software starts a maintenance command by writing ``MAINT_CMD`` after setting the range registers. One command runs at a time, and ``MAINT_STATUS`` shows busy from the write that starts it until it ends. The end of every command sets the maintenance done interrupt. Range commands walk sets, not addresses, so their time depends on the cache and directory size and not on the range. The range is the line addresses from ``MAINT_START`` to ``MAINT_END``, both included. When the start is above the end the range is empty, and the command walks and ends without changing anything.

Flush range
  Every exclusive owner of a line in the range is downgraded with SnpData, and its dirty data is written into the cache. Maintenance passes may use every way, so this data is never written around. Every dirty cache line in the range is then written to memory and kept clean.

Invalidate range
  Every host copy of a line in the range is invalidated with SnpInv. Every cache line in the range is then written back if dirty and invalidated.

Directory scrub
  Every directory entry is read, and an entry with a corrected error is written back. A scrub also runs every ``SCRUB_INTERVAL`` x 1024 cycles when the interval is not zero.

Release failed writes
  The failed-write tables and their overflow flags are cleared. Later reads of those lines that miss the cache return memory data again. A copy that a read cached while the write had failed, or while the overflow flag was set, keeps that poison until a write covers its words or the line leaves the cache. A single line leaves the table earlier when a full-line write of it succeeds or a host writes it in full (see Errors and poison), but only this command clears an overflow flag. The command ends in the cycle after it starts.

When a range command ends, memory holds every write whose WriteGrant, or whose snoop data, reached the block before the command was written. This covers a WriteNoSnoop written around the cache as well as dirty lines in the cache. To keep that promise the engine finishes its directory walk first, then waits until every tracker that was busy at that point has completed, and only then walks the cache. ``MAINT_STATUS`` reports a memory write error met during the command: the bit is set by any memory write error (log type 9) reported between the write that starts the command and its end, whatever line it hit.

Requests keep flowing during a command. A maintenance operation takes its place in a line's order like a request, so a request to a line in the range is served either before the operation or after it. A line that a request brings back into a host or the cache during the command may still be there when the command ends.

With no request to the range during the command, the outcome is exact.

.. list-table::
   :header-rows: 1

   * - command
     - hosts afterwards
     - cache afterwards
     - memory afterwards
   * - flush range
     - no host holds a line of the range in UC or UD. A former owner that answered S holds it in SC and stays named in the entry, one that answered I is removed
     - every line of the range that was cached is still cached and clean
     - the last write of every line of the range, with its poison bits
   * - invalidate range
     - no host holds a line of the range, and every entry of the range is I
     - no line of the range is cached
     - the last write of every line of the range, with its poison bits

A maintenance snoop counts in ``SNOOPS``, and in ``BROADCAST_SNOOPS`` when its entry is in broadcast mode. It is not a back-invalidation. A cache line dropped by invalidate range counts in ``EVICTIONS``. Maintenance operations are not counted as hits or misses.

Directory scrub
---------------

A scrub reads every directory entry of every slice. It treats the errors it finds as a request that hits the entry would.

.. list-table::
   :header-rows: 1

   * - error found
     - outcome
     - log type
   * - single-bit error in the tag or in the state and pointers
     - the corrected entry is written back and counted
     - 2
   * - double-bit error in the state or pointers
     - SnpInv to every enabled host, any dirty data written into the cache (a scrub may use every way), then the entry is I. The record carries the line address and the syndrome of the state code
     - 5
   * - double-bit error in the tag
     - the entry is dropped, fatal interrupt, logged with slice, set and way
     - 4

The background scrub is started by a counter of cycles. The counter restarts when ``SCRUB_INTERVAL`` is written and when a scrub ends, and a scrub starts when it reaches ``SCRUB_INTERVAL`` x 1024. A background scrub does not show in ``MAINT_STATUS`` and does not set the done interrupt, and the errors it finds are logged as above. A command written while a background scrub runs is accepted at once and shows busy, and it starts when the background scrub has ended. A background scrub that falls due while a command is busy waits for it to end.

Host removal
------------

Software removes a host with the remove host command. The block raises the fence of the host's port in the second cycle after the access phase of the command, or in the second cycle after the last cycle of a background scrub that the command waited for. ``HOST_ENABLE`` reads the host's bit clear from the cycle after the fence is raised.

* The port accepts nothing more from the host and returns no credits. It drops the requests in its ingress queue, and drops without logging every message that the host sends after the fence.
* The port answers every snoop it holds, owes, or later receives for the host with a SnpResp that the slice treats as removed.
* The port drops egress to the host and sends nothing to it. For dropped read data it acts as the CompAck, and for a WriteGrant it acts as a cancel. Its egress credits are set to zero.
* Once the messages already accepted from the host have drained, each slice closes every wait on the host: a CompAck, write data or snoop data that has not arrived. A line whose dirty data is missing this way is poisoned.
* Requests from the host that were already past the port complete without naming the host in the directory. Their snoops go out as for any request, and a host that such a snoop invalidates leaves the entry.

The port registers the fence and acts on it from the next cycle. In the cycle in which the fence is raised the port still works as before: it accepts a message for which the host holds a credit, and a message or credit pulse that it sends then reaches the host in the next cycle. From the second cycle after the fence is raised the port sends the host nothing.

The engine then waits until the router holds no request from the host and every tracker busy at fence time has completed. It walks the directory, removes the host from every entry, and poisons every line the host held as exclusive owner, because the home cannot tell a clean unique line from a dirty one. A removed answer from an owner also poisons the line. The command ends when the walk has ended.

The walk reads a set and then acts on each marked line in the line's own order. A line's entry can be evicted from the directory between the two, and the eviction then invalidates the line's holders. The line's action finds no entry and changes no directory entry, and no other line's entry in the set is touched.

A request of the host that is past the port can find its line's directory entry with a double-bit error in its state or pointers. It treats the entry as lost once, as any request does. Every enabled host gets one SnpInv, one type-5 record is logged and counted, and the entry goes to I. The request then runs again, finds the entry in I, snoops nobody and completes, so the removal can end.

A ReadOwn that still waits for its CompAck is treated as exclusive ownership, because its data may have reached the host and the home cannot tell whether the host wrote the line. This holds for every ReadOwn of the host that reached the slice's decision while ``HOST_ENABLE`` was set. One decided after the fence is a request past the port, and its data never reaches the host. A ReadOwn that leaves the host shortly before the fence can therefore end either way, poisoned or with its line unchanged.

A poisoned line has every word poisoned in the cache, and the line is dirty, so memory receives the poison when the line is written back. When the tracker whose data is missing belongs to a class with an empty way mask, the poisoned line is written around to memory instead. A read of it returns every word poisoned until a full write. The poisoned words hold zero. Poisoning by removal is not logged as an error.

.. list-table::
   :header-rows: 1

   * - what the host left behind
     - outcome
   * - exclusive ownership named in a directory entry
     - the line is poisoned and the entry goes to I
   * - a shared pointer or sharer bit
     - removed. An entry left with no holder goes to I
   * - a broadcast entry
     - unchanged. The host is no longer enabled, so it gets no broadcast snoops
   * - a snoop owed as exclusive owner
     - answered removed, the line is poisoned
   * - a snoop owed as sharer
     - answered removed and taken as I
   * - snoop data promised by a SnpResp that has not arrived
     - the line is poisoned
   * - a WriteBack or WriteNoSnoop granted, or due to be granted, whose data has not all arrived
     - the line is poisoned
   * - a ReadShared waiting for its CompAck
     - completes as if acknowledged. The directory is not changed for the host
   * - a ReadOwn waiting for its CompAck
     - completes as if acknowledged, the line is poisoned and the entry goes to I
   * - a request in the port's ingress queue or at the router
     - dropped, or completed without naming the host in the directory if it already left the router

A removed host's ``HOST_ENABLE`` bit cannot be set until the command has ended, and a write that tries leaves it clear. After the bit is set, the port leaves the fence one cycle later and returns its initial ingress credits one pulse per cycle as it does after reset, the first of them two cycles after the bit is set. The host returns its initial egress credits as after reset. The port counts them from the cycle in which the bit is set, and the home may send from the cycle after the first pulse. A remove host command for a host that is already disabled is accepted and runs the same steps.

Classes
-------

Hosts are grouped into classes. A class owns a cache way mask and a memory bandwidth limit, and every request belongs to the class of its host. The number of classes is the parameter ``CLASSES``, from 1 to 16, and software reads it in ``PARAM3``.

.. list-table::
   :header-rows: 1

   * - build
     - ``HOSTS``
     - ``CLASSES``
     - ``CACHE_WAYS``
   * - large
     - 16
     - 16
     - 16
   * - small, and the layout build
     - 4
     - 4
     - 8
   * - 64 hosts, one pointer (``WIDE``)
     - 64
     - 16
     - 4
   * - full map (``FULLMAP``)
     - 8
     - 8
     - 4
   * - one slice (``ONESLICE``)
     - 2
     - 1
     - 4
   * - sixteen slices (``MANYSLICE``)
     - 6
     - 3
     - 4
   * - twelve cache ways (``ODDWAYS``)
     - 8
     - 4
     - 12

Each host has a class field in the ``HOST_CLASS`` registers, which resets to the host index modulo ``CLASSES``. Where ``CLASSES`` equals ``HOSTS`` every host is therefore a class of its own after reset. A write of ``CLASSES`` or more to a field leaves that field unchanged, so no request ever carries a class that has no mask or limit.

A request takes its class when its host port first offers it to the router. Until then it has no class of its own, and the throttle of the host's current class governs it (see Throttle). The class travels with the request through the router to the slice, and the request keeps it for its whole life. Every pass of the request uses it, including replays, retries and second passes, even when the host's field has changed since. The throttle that holds a request back and the class that the request is charged to are therefore always the same.

A class write whose access phase is in cycle n applies to every offer first made in cycle n + 2 or later. Requests still queued at the port at that time take the new class, however long they have waited. A request first offered before cycle n + 2 keeps the old class, also while its offer still waits for the router.

A directory eviction tracker takes the class of the request whose pass created it. Maintenance operations, the directory scrub and host removal belong to no class. Their passes use no mask and are never charged.

Way partitioning
----------------

Each class has a way mask in ``CLASS_WAY_MASK``, one bit per cache way, which resets to every way. The mask governs allocation and replacement only.

* A lookup hits in any way, whichever class filled it. A hit never moves a line. WriteBack data, a WriteNoSnoop merge and dirty snoop data for a line that hits are written into the way that holds it.
* A miss may allocate only a way that is in its class's mask and is not pending (awaiting a fill or write data). Such a way is called allowed below.
* SRRIP victim choice looks only at the allowed ways. Aging changes every way of the mask, pending or not, and no way outside it. A miss therefore never ages or evicts a line in a way outside its class's mask, and with a full mask it ages as before.
* Directory ways are never partitioned. Directory victim choice, back-invalidation and the maintenance walks cover every way, as before.

After reset every mask holds every way, and only pending ways limit allocation.

No allowed way
~~~~~~~~~~~~~~

A request whose class has an empty mask never allocates. The pass that makes the request's cache decision records this, and the request allocates nothing for the rest of its life. Data that it would have placed in the cache is written around to memory instead. A class with an empty mask is therefore a streaming class.

.. list-table::
   :header-rows: 1

   * - request
     - outcome when its class's mask is empty and the line misses
   * - ReadShared, ReadOwn, ReadOnce
     - the requester is filled from memory and the line is not cached
   * - a read as above whose snoop returns dirty data
     - the data is forwarded to the requester and written around to memory by the tracker's second pass
   * - WriteBack
     - WriteGrant as usual. The data is written around to memory by the second pass, with full strobes
   * - WriteNoSnoop
     - written around to memory with the byte mask, as for every WriteNoSnoop that misses

A tracker that writes dirty snoop data around stays ordered on its line until the write is in the slice's pending-write table. The next request to the line is ordered behind it, and its memory read waits for the write response, so it returns the snooped data. Without this, a ReadShared from a class with an empty mask that snoops a dirty owner would leave both hosts holding the line clean and memory stale.

When the mask holds ways but every one of them is pending in the set, the release behaviour is kept. A read is served from memory without allocating. A WriteBack's data, and dirty snoop data for a read that allocated nothing, wait for a way and retry until an allowed way frees. The wait is bounded because pending ways belong to trackers of other lines, which complete on memory returns and host data alone. With every mask full this is exactly the release behaviour, so nothing changes at reset values.

A later pass that places data in the cache (dirty snoop data, or the dirty data that a directory eviction tracker receives from its back-invalidation) writes it into the line's way when the line hits. On a miss, the pass writes the data around when the request allocates nothing or when its class's mask is empty at that pass. Otherwise it allocates an allowed way of its class, or waits for one and retries. A read that hit can meet this case when another line's miss evicted its line while its snoops were out.

Mask changes
~~~~~~~~~~~~

Each slice keeps its own copy of the masks, loaded one cycle after the registers change, and every pass reads its class's mask from that copy at P2. A mask write whose access phase is in cycle n governs every pass whose P2 falls in cycle n + 2 or later. Every pass of a request that arrives at its host port in cycle n or later uses the new mask. A request already in flight may take some passes under the old mask and later ones under the new one.

* A way that a pass allocated stays with its tracker until the tracker completes, even if the way has left the mask since.
* A request whose cache decision found an empty mask still writes around, even if its mask has gained ways since.
* Lines in a way that leaves a class's mask stay in the cache and still hit. They leave when a class whose mask holds that way evicts them, or by maintenance. No flush is needed to repartition.

Bandwidth regulation
--------------------

Each class has a memory bandwidth limit in ``CLASS_BW``: an enable bit, a rate in lines per 1,024 cycles, and a burst in lines. A rate of 1,024 is one line per cycle. The rate is stored as 1 to 1,024, so a regulated class always makes progress, and the burst as 0 to 4,095. The Registers section gives how written values are stored. Every class is disabled after reset.

Charges
~~~~~~~

Every memory read or write that a pass of a request, or of a directory eviction tracker, issues is charged as one line to the class of that request or tracker. The charge is made in the P4 stage of the pass, whether or not the class is enabled. A pass issues at most two such lines, and each slice reports at most one charge per cycle. The write-back of a tag whose state code is uncorrectable is charged to the class of the request or eviction tracker whose pass found it.

.. list-table::
   :header-rows: 1

   * - pass
     - lines charged
   * - read that misses and allocates
     - 1, or 2 when the victim is dirty
   * - read that misses with no allowed way
     - 1
   * - WriteBack that misses and allocates
     - 0, or 1 when the victim is dirty
   * - second pass that writes around (WriteBack, WriteNoSnoop or dirty snoop data)
     - 1
   * - second pass that places dirty snoop data and allocates
     - 0, or 1 when the victim is dirty
   * - eviction tracker's pass that places dirty data
     - 0 on a hit, 1 when it allocates over a dirty victim or writes around
   * - memory read of a clean line after an uncorrectable data error
     - 1
   * - write-back of a tag with an uncorrectable state, before the pass is repeated
     - 1
   * - a pass that hits and writes nothing back, CleanEvict, WbCancel
     - 0
   * - maintenance, scrub and host removal passes
     - never charged

A pass that hits is never charged. A class whose requests all hit can still be charged in two cases, and otherwise runs at full speed under any limit.

* A hit that allocates a directory entry can create a directory eviction tracker of its class. The dirty data that the back-invalidation returns is placed in the class's ways, or written around when its mask is empty, and the tracker is charged when it allocates over a dirty victim or writes around. This data can belong to another class's host.
* A pass that meets a tag with an uncorrectable state writes it back and is charged one line.

Token count
~~~~~~~~~~~

The regulator keeps a signed token count per class, in units of 1/1,024 line. Let R be the class's rate, B its burst and L the number of its lines that the count takes in a cycle, summed over the slices. At the end of every cycle the count is updated.

* While the class is disabled, the count is set to B x 1,024 and L is dropped.
* While it is enabled, the count becomes ``max(-4096 * 1024, min(C + R, B * 1024) - 1024 * L)``. C is the count, except in the first enabled update after a disabled one, where C is B x 1,024 with the B of that update.

The count never falls below -4,096 x 1,024, a debt of 4,096 lines (the debt floor). The class is throttled exactly while its count is negative. Enable, rate and burst act in the update of the cycle after the access phase that writes them. Disabling a class therefore clears its debt, and a lower burst caps the count at once. Enabling a class starts it from a full burst, and a write that sets ``ENABLE`` and a new ``BURST`` together starts it from the new burst. Charges from several slices in one cycle are summed before the floor is applied.

A charge that leaves its slice in cycle n is taken by the count in the update at the end of cycle n + 1, so the throttle shows it from cycle n + 2. The host ports hold every new offer of the class's hosts from cycle n + 3. In the other direction, when the update at the end of cycle m leaves the count at zero or above, the ports may offer again from cycle m + 2. A write that disables a class with its access phase in cycle n therefore lets the class's held requests be offered from cycle n + 3. The count is not visible to software. ``CLASS_LINES`` counts every charged line, enabled or not.

Throttle
~~~~~~~~

While a class is throttled, the host ports of its hosts offer no new request to the router. A host port offers each slice the oldest request queued for it. Each new offer is gated by the throttle of the host's current class and takes that class. An offer already made stays until the router takes it, so the throttle holds back only requests that have not yet been offered. A host of a throttled class can therefore still have one offered request per slice taken. Requests past the port finish normally and keep charging. The request channel then backs up into the host's credits.

An offer is withdrawn in two cases apart from a reset. Removal drops it with the port's queue (see Removal and reset). A port whose oldest request is illegal holds back every offer until that request's Error response is sent, as the release port does. The response counts as sent when it enters the port's response queue, and it can reach the host some cycles later, behind responses already queued. Each request is then offered anew, under the throttle and class that stand at that time.

The snoop, response and data channels are never throttled. A throttled host still answers snoops and sends write data, so coherence never waits on the regulator. A held request takes no tracker, miss queue slot or victim buffer entry in any slice, so it delays no other class.

The throttle of a host follows the host's current class field. It switches to a new class in the cycle from which new offers take that class (n + 2 for a write in cycle n), so a queued request moved to an unregulated class is no longer held.

Bounds
~~~~~~

A request is held from the cycle in which it would be offered but for the throttle until the cycle in which it is offered. The count never falls below the floor and gains R in every cycle without a charge. With the rate unchanged, the hold therefore ends within

  (4,096 + 1) x 1,024 / R + 4 cycles

of the later of its start and the last charge of its class to leave a slice during the hold. The router then takes the request after at most ``HOSTS`` - 1 requests of other hosts to the same slice, because it arbitrates round-robin over the hosts that offer to each slice. That is ``HOSTS`` cycles while the slice takes a request from the router every cycle. For example, with no charge during the hold, a request of a class at R = 1 is offered within 4,195,332 cycles (11.7 ms at 360 MHz), and at R = 1,024 within 4,101 cycles. For a request of a regulated class, the completion bound of the Invariants section runs from the cycle in which the router takes it.

Over any window of W cycles in which a class stays enabled with the same rate and burst and its count stays above the floor, the lines charged to it grow by at most R x W / 1,024 + B + F. F covers the lines in flight and is the sum of three terms.

* Three lines for each request of the class that is outstanding in the cycle of the window, or of the three cycles before it, in which the class has the most. A request is outstanding from its acceptance at the port until it and any eviction tracker that its passes created have completed.
* Twelve lines for each host of the class, for the requests that a port can accept from the cycle in which a charge leaves its slice to the cycle in which the ports gate on it (n to n + 3).
* One line for each write-back of a tag with an uncorrectable state charged to the class in the window.

A request and its eviction tracker charge at most three lines together, plus one for each tag with an uncorrectable state that their passes write back. The first term covers the three lines and the third term the write-backs.

Races
~~~~~

.. list-table::
   :header-rows: 1

   * - meeting
     - outcome
   * - a class write and requests queued at the port
     - an offer first made in cycle n + 2 or later takes the new class and is gated by its throttle. An offer made earlier keeps the old class
   * - a class write and requests in flight
     - they keep their class. The host's throttle follows the new class from cycle n + 2
   * - a mask write and a pass in flight
     - the pass uses the mask in its slice's copy at its P2
   * - a rate or burst write and a charge
     - the update of cycle n + 1 applies both, the new limit and the charge
   * - disabling a class and a charge
     - an update in which the class is disabled sets the count to a full burst and drops the charge. ``CLASS_LINES`` counts it
   * - enabling a class and a charge
     - the first enabled update starts from a full burst of the burst written with the enable, and takes the charge
   * - a counter clear and a charge
     - as for the event counters, in the Registers section
   * - two slices charging one class in one cycle
     - both charges are summed and taken in one update

Removal and reset
~~~~~~~~~~~~~~~~~

Removing a host fences its port as for any host. The port drops its queued requests, held or offered. This is one of the two cases, with an illegal oldest request, in which an offer is withdrawn (see Throttle). Requests of the host past the port complete and are charged to their class as usual. Removal changes no class field, mask, limit or count, and a host enabled again may find its class still throttled.

A reset in mid-traffic returns every class field, mask and limit to its reset value and clears ``CLASS_LINES``. Every count is set to the reset burst of 64 lines and no class is throttled. Charges in flight are lost with the transactions that made them.

Prefetch
--------

The block can fill lines from memory ahead of a host's strided reads. A stride detector at each host port watches the host's reads in arrival order and asks for the lines that a confirmed stream will read next. Its prefetches travel on a prefetch lane of their own to the slice that owns each line, where a prefetch takes a request tracker, reads the line from memory and installs it without telling any host. A later read of the line then hits, or waits on a fill that is already in flight.

Prefetching is enabled per host in ``PREFETCH_ENABLE``, which resets to zero. With every bit clear the block behaves exactly as it does without the feature, apart from the ``VERSION`` and ``PARAM3`` values.

Parameters
~~~~~~~~~~

``PREFETCH_STREAMS`` is the number of stream entries per host port, and 0 builds no detector. ``PREFETCH_TRACKERS`` is the number of request trackers of a slice that may hold prefetches at once. It is never more than a quarter of the slice's request trackers, and it is unused in a build without a detector. Software reads both in ``PARAM3``.

.. list-table::
   :header-rows: 1

   * - build
     - ``PREFETCH_STREAMS``
     - ``PREFETCH_TRACKERS``
     - request trackers per slice
   * - large
     - 8
     - 16
     - 108
   * - small, and the layout build
     - 8
     - 8
     - 52
   * - 64 hosts, one pointer (``WIDE``)
     - 4
     - 8
     - 52
   * - full map (``FULLMAP``)
     - 8
     - 4
     - 26
   * - one slice (``ONESLICE``)
     - 0
     - 2
     - 10
   * - sixteen slices (``MANYSLICE``)
     - 8
     - 2
     - 10
   * - twelve cache ways (``ODDWAYS``)
     - 8
     - 4
     - 26

Two design values hold on every build: each port's prefetch queue has 4 entries, and the age limit is 16 cycles.

``PREFETCH_CONFIG`` holds three fields for the whole block: the region code c (0 to 9), the degree (1 to 4) and the distance (1 to 32). A region is 64 << c lines (4 KiB << c, up to 2 MiB), and R below is that line count.

Training
~~~~~~~~

The detector of a port takes every request that the port accepts from its host, in arrival order, at most one per cycle. Only ReadShared, ReadOwn and ReadOnce train. Every other request, an illegal opcode included, leaves the table unchanged. The detector never holds back the port's ingress.

Each stream entry holds these fields.

.. list-table::
   :header-rows: 1

   * - field
     - contents
   * - valid
     - the entry describes a stream
   * - last line
     - the 42-bit line address of the stream's newest access
   * - stride
     - signed, 1 to 63 lines either way, or 0 for none
   * - ahead
     - 0 to 32, the strides beyond the last line that the stream has already asked for
   * - last asked
     - the offset within the region of the newest line asked for. While ahead is above zero it equals the last line's offset plus ahead x stride

A line's region base is its address with the low log2(R) bits cleared, and its offset is those low bits. An entry matches an access when it is valid and its last line has the access's region base under the current region code. The outcome of the detector must equal the steps below taken one access at a time in arrival order. For an access at line L, with offset o:

1. Lookup. At most one entry matches.
2. Miss. The entry at the rotating pointer is replaced by a valid entry with last line L, stride 0 and ahead 0, and the pointer advances by one, wrapping at ``PREFETCH_STREAMS``. The pointer is 0 after reset and after every clear. A miss asks for nothing.
3. Hit. Let d be o less the offset of the entry's last line, as a signed number.

   * With d = 0 nothing changes and nothing is asked for.
   * With d equal to a nonzero stride, ahead becomes max(ahead - 1, 0), and last line becomes L. The access is confirmed.
   * Otherwise the stride becomes d if its magnitude is from 1 to 63 and 0 if not, ahead becomes 0, and last line becomes L. The access is not confirmed.

4. Candidates. A confirmed access takes its base from last asked when ahead (after step 3) is above zero, and from o when it is zero. Candidate j, for j from 0 to 3, is base + (j + 1) x stride. It is produced when j < degree, ahead + j + 1 <= distance, and its offset lies from 0 to R - 1. The candidates produced are therefore j = 0 to n - 1 for some n <= degree. Then ahead grows by n, and last asked becomes candidate n - 1 when n is above zero.

A stream is thus confirmed by two equal strides in a row, which is three accesses: the second sets the stride and the third matches it. Every line asked for lies in the access's region, from L + stride to L + distance x stride in the stream's direction, and one stream never asks for a line twice between retrains. Degree and distance are read when an access is processed, so a write of either acts from the next access and clears nothing.

For example, with a 4 KiB region, degree 4 and distance 16, reads of lines 0x100, 0x101 and 0x102 confirm a stream at the third read, which asks for 0x103 to 0x106 (ahead 4). A read of 0x103 then asks for 0x107 to 0x10A (ahead 7). Once ahead reaches 16 each further read asks for one line, and no line past 0x13F, the end of the region, is asked for.

Prefetch queue
~~~~~~~~~~~~~~

Candidates enter the port's prefetch queue of 4 entries in candidate order. An access at the training input in cycle t pushes its candidates at the clock edge that ends cycle t + 2. The room is the number of free entries at the start of cycle t + 2, and an entry that leaves in that cycle makes no room in it. Candidates beyond the room are dropped, and those before them are pushed.

The queue head is offered on the prefetch lane to the slice that the slice hash gives for its line, with the host index and a class. The head is offered in every cycle in which the detector is enabled and the throttle of the class it carries is low, and it leaves the queue at the end of the cycle in which the router takes it. A head that has not been taken after 16 cycles at the head (the first cycle counts as 1) leaves at the end of its 16th cycle and is dropped. The age counts every cycle at the head, throttled or not, and a head taken in its 16th cycle is issued. Unlike a demand offer, a prefetch offer may disappear at any point. An offer stands in consecutive cycles only. Its first cycle takes the host's current class, under the same rule as a demand offer (a class write in cycle n applies from cycle n + 2), and later cycles keep that class. A cycle without an offer ends it, and the next offer of the same head takes the class anew. Throttling stops the offers but not training. The hold that an illegal oldest request puts on the port's demand offers does not apply to the prefetch head.

Clears
~~~~~~

A port's detector is enabled in a cycle when the host's ``PREFETCH_ENABLE`` bit and its ``HOST_ENABLE`` bit are set, the port is not fenced for removal, and ``PREFETCH_CONFIG.REGION`` is not written. In a cycle in which it is not enabled it ignores the training input and offers nothing, and at the end of the cycle it clears every stream entry, every access in flight in its pipeline, the rotating pointer and the queue. The queue entries cleared are counted as port drops, and the stream entries are not counted. An access whose cycle t + 1 or t + 2 is not enabled is lost to the clear.

A write with its access phase in cycle n acts from cycle n + 1. Every write of ``PREFETCH_CONFIG`` with byte lane 0 strobed counts as a write of the region field, whatever its value, so cycle n + 1 is not enabled at any port. A change of the region code would otherwise leave entries that no longer match their own region.

Router
~~~~~~

Each slice has a round-robin arbiter over the hosts' prefetch offers for it and a one-entry prefetch register, loaded when it is empty or is emptied in the same cycle. The slice's request input takes the head of the slice's demand queue whenever there is one, and the prefetch register only when the demand queue is empty, so demand order, demand fairness and demand latency are unchanged. A prefetch enters a slice as a request with opcode 6, its host, its line, its class and rid 0.

The register drops its entry in any cycle in which one of these holds, and the entry is then not offered to the slice:

* it has been in the register for 16 cycles (the first counts as 1) and is not taken in the 16th,
* its host is fenced or disabled, or the host's ``PREFETCH_ENABLE`` bit is clear,
* the regulator's throttle of the entry's class is high.

The router's report of the hosts that it holds requests of covers its demand queues only, so a removal never waits for a prefetch.

Prefetch in the slice
~~~~~~~~~~~~~~~~~~~~~

The slice's ready for the router is the same for a prefetch as for demand, a free request tracker. A prefetch takes the tracker only while fewer than ``PREFETCH_TRACKERS`` trackers of the slice hold prefetches. Otherwise the slice takes it and drops it at once. Demand therefore always has the other request trackers.

P0 issues a prefetch's first pass from a slot of its own, and only in a cycle in which no other source offers an operation to P0 (no continuation, no maintenance operation and no new request). Prefetches that wait there are taken oldest first, and each passes the set and bank conflict checks and takes a victim buffer token like any pass. It claims no eviction tracker. A prefetch accepted at the edge that ends cycle t and whose first pass has not issued by cycle t + 16 is dropped at the end of that cycle, and its tracker is freed.

At P2 the prefetch is ordered like any request, except that it never chains. If another tracker is ordered on its line, it is dropped, its tracker is freed and nothing is written. Otherwise it becomes the tail of its line, and every later request to the line chains behind it.

A prefetch pass never holds another operation at P0. When a continuation, a maintenance operation or a new request is offered to P0 and its set or bank conflict check fails only on prefetch passes in P1 to P3, it issues in that cycle and those prefetch passes are killed. A killed pass writes nothing, returns its reservations, is left out of the tail compare of later passes, and its tracker is freed with an order drop. A new request likewise goes straight to P0, past the new-request stage, when only prefetch passes are in P1 to P3.

A read (ReadShared, ReadOwn or ReadOnce) that reaches P2 while a prefetch of its line heads the line's order and that prefetch's fill has not yet arrived takes the prefetch over instead of chaining behind it. Its first pass runs at once and becomes the tail of the line. At P3 it finds the line in the prefetch's way, takes that way as its own allocation in the state its opcode writes, updates the directory and answers as a read miss does, and sends no memory read. The prefetch's read becomes the read's own, so its fill reaches the host through the fill bypass and is written into the data array by the read's tracker. The line counts as filled and useful at that P4. The prefetch's tracker stays busy until the read's fill has been taken, because the memory read carries that tracker's index as its tag, and it is then freed without writing anything. A read takes a prefetch over only while nothing is chained behind the prefetch, and otherwise chains behind the line's tail. Every other request kind, and a read that reaches P2 after the fill has arrived, chains behind the prefetch and runs when it completes.

At P3 the prefetch is dropped, with its tracker freed, in the cases of the table. It then writes only what the table gives, which is what a first pass of a demand request would write for the same error.

.. list-table::
   :header-rows: 1

   * - found at P3
     - outcome
   * - the line hits the cache, in any state
     - dropped
   * - the line's directory entry is exclusive
     - dropped, because memory may be older than the owner's copy
   * - the class's mask is empty, or every allowed way is pending
     - dropped
   * - a correctable error in a tag or directory entry of the rows read
     - the corrected entry is written and logged (type 1 or 2), then dropped
   * - an uncorrectable address tag
     - the entry is dropped and logged (type 4), then the prefetch is dropped
   * - an uncorrectable tag state
     - the line is written back as dirty, logged (type 5) and charged to the prefetch's class, then the prefetch is dropped
   * - an uncorrectable state or pointers in the line's directory entry
     - dropped. The entry is left as stored and nothing is logged, and the next request to the line recovers and logs it
   * - the line is held in the failed-write table, or the table has overflowed
     - dropped, not logged
   * - an invalidate range command is busy
     - dropped, whether or not the line is in the range

Otherwise the prefetch allocates like a read miss. It chooses an allowed way of its class's mask and ages the mask's ways, sends a dirty victim to memory through the victim buffer and the pending-write table, and reads the line through the miss queue, where the read waits for a pending write of the line. It is charged one line, or two with a dirty victim, to its class. The tag is written at P4 in the PREFETCHED state (line state 3) with RRPV 3, so an unused prefetch is the next victim of its set. The prefetch allocates no directory entry, changes no directory entry and sends no snoop. The way stays pending until the fill is written into the data array, and the prefetch then completes (filled).

A fill that returns poisoned, with an ``rresp`` error or any ``ruser`` bit set, installs nothing. The tracker takes a second pass that writes the way invalid and charges nothing, and the prefetch counts as dropped at P3. Stored poison and a line whose write fails while the read waits are not logged, because memory or the write error has been reported already. An ``rresp`` error on a prefetch read is logged once by the memory port as a memory read error (type 8) with the prefetch flag of the record set.

PREFETCHED behaves as clean everywhere. A victim in that state is not written to memory, and hits, flush range, invalidate range and removal treat it as a clean line. The first pass of a host request other than CleanEvict that hits a PREFETCHED line counts it as useful and writes it CLEAN at its P4, or DIRTY where the request writes it. This holds for the first pass of a WriteNoSnoop and of a WriteBack that gets WbCancel too. A pass that replays to correct an ECC error writes only the corrected entry, so it neither changes the state nor counts, and the line is counted once, by the pass that writes its state. A CleanEvict leaves the state alone. A read that arrives while the prefetch's fill is in flight takes the prefetch over, as above, and counts the line as useful once. Another request kind chains behind the prefetch tracker, and its first pass hits when it wakes, which is counted as useful once. A line that leaves the cache while still PREFETCHED, by an eviction or by invalidate range, counts as unused. A tracker busy with a prefetch at a fence or a drain finishes within the memory latency like any other.

A prefetch pass counts in neither ``HITS`` nor ``MISSES``. Its evictions count in ``EVICTIONS``, and its charges in ``CLASS_LINES``.

What a host sees
~~~~~~~~~~~~~~~~

A prefetch sends no message to any host. It never allocates or changes a directory entry, except for the ECC correction of the table above, and never allocates outside its class's mask. A line is prefetched only while no host owns it, no tracker is ordered on it, no write of it is pending in memory and none has failed, so a PREFETCHED line holds the data that memory holds and that every host would read. Every read therefore returns the same value with prefetching on as with it off. Timing, the hit and miss counts, the evictions and the charges differ.

Races
~~~~~

.. list-table::
   :header-rows: 1

   * - meeting
     - outcome
   * - a prefetch and a request of any kind to one line, the request ordered first
     - the prefetch is dropped at P2
   * - a request of any kind to a line whose prefetch is ordered and not yet complete
     - a read that arrives before the fill takes the prefetch over and receives its fill. Any other request, and a read that arrives after the fill, chains behind the prefetch and runs when it completes. It hits the PREFETCHED line if the prefetch filled it, and otherwise finds the line as the prefetch found it
   * - a ReadOwn completed before the prefetch's P2
     - the entry is exclusive, or the line hits, so the prefetch is dropped at P3
   * - a granted WriteBack of the line
     - its tracker is ordered until its data has arrived, so the prefetch is dropped at P2. After it completes the line hits the cache or has a write pending, and the prefetch is dropped at P3 or waits for the write response
   * - a WriteNoSnoop or WriteBack written around the cache, or a dirty victim of the line, still in memory's write path
     - the prefetch's read waits for the write response. If the write fails meanwhile, the fill is poisoned and installs nothing
   * - a CleanEvict behind a filled prefetch
     - runs as usual, and the line stays PREFETCHED
   * - a directory eviction tracker or a maintenance action pass on the line
     - ordered like a request, as in the first two rows
   * - a flush range command's cache walk and a prefetch in the same set
     - the order is free. A line filled after its set was scanned is still PREFETCHED when the command ends, and flush range leaves every PREFETCHED line as it is
   * - an invalidate range command and a prefetch
     - a prefetch that reaches P3 while the command is busy is dropped there. One that passed P3 before is busy at the drain that ends the directory walk, so the cache walk finds its line and drops it. With no request to the range during the command, no line of the range is cached when it ends, as without prefetching
   * - two prefetches of one line, from one host or two
     - the second is dropped at P2, or at P3 by the hit
   * - a prefetch and a demand request at the router's slice input in one cycle
     - the demand request is taken
   * - prefetch offers of several hosts to one slice
     - round-robin, one per cycle into the prefetch register
   * - a prefetch and an operation of another line in the same cache or directory set
     - a prefetch issues from its slot only in a cycle in which no other operation is offered, and an operation offered while prefetch passes of its set or bank are in P1 to P3 issues at once and kills them (order drop). A prefetch never holds another operation at P0
   * - a mask write and a prefetch in flight
     - the prefetch uses the mask in its slice's copy at its P2
   * - a throttle that rises while a prefetch of the class is queued, in a router register or in a slice
     - the port stops offering, the router drops its entry, and a prefetch that holds a tracker runs on and is charged
   * - a host removal and the host's prefetches
     - the port clears its queue and the router drops its entries from the fence. A prefetch already in a slice, or taken in the cycle of the fence, runs on, and the removal walk does not depend on it because it changes no directory entry

Bounds
~~~~~~

A prefetch waits at most 16 cycles at the port's queue head, 16 in the router register and 16 at P0. After that it waits only for its memory read and one pass. The removal drain waits for the demand requests at the router and for the trackers busy at the fence, prefetch trackers included, and so ends as before.

The bounds of Bandwidth regulation hold unchanged when a prefetch counts as a request of its class, outstanding from its push into the port's queue until it completes or is dropped. A prefetch charges at most two lines. The router drops on the regulator's throttle, which shows a charge that leaves a slice in cycle n from cycle n + 2, so every prefetch that enters a slice after that charge was already in a port's queue or a router register in cycle n.

Counters
~~~~~~~~

Nine 48-bit counters follow each prefetch (see Registers). A port, a router register or a slice can report more than one event in a cycle, so each counter takes a count per source per cycle.

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - ``PF_ISSUED``
     - queue heads taken by the router
   * - ``PF_DROP_PORT``
     - candidates that found the queue full, heads that aged, and queue entries cleared
   * - ``PF_DROP_ROUTER``
     - entries dropped by a router prefetch register
   * - ``PF_DROP_SLICE``
     - prefetches dropped at acceptance for the tracker budget, and at P0 for their age
   * - ``PF_DROP_ORDER``
     - prefetches dropped at P2
   * - ``PF_DROP_OUTCOME``
     - prefetches dropped at P3, and poisoned fills
   * - ``PF_FILLED``
     - fills written into the data array
   * - ``PF_USEFUL``
     - PREFETCHED lines hit by a host request
   * - ``PF_UNUSED``
     - PREFETCHED lines evicted or invalidated

When no prefetch is in a router register or a slice, the counts satisfy

  ``PF_ISSUED`` = ``PF_DROP_ROUTER`` + ``PF_DROP_SLICE`` + ``PF_DROP_ORDER`` + ``PF_DROP_OUTCOME`` + ``PF_FILLED``,

and the candidates produced equal ``PF_ISSUED`` + ``PF_DROP_PORT`` plus those still queued. ``PF_FILLED`` equals ``PF_USEFUL`` + ``PF_UNUSED`` plus the lines still PREFETCHED in the cache, plus every PREFETCHED line whose tag was lost to an uncorrectable error (a dropped address tag or a lost tag state), which is counted neither useful nor unused.

Registers
---------

.. include:: registers.rst
