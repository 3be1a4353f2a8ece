Duitama-MSC design notes
========================

Duitama-MSC is a memory-side cache and coherent home agent. Requests from the host ports are hashed by line address to one of the slices. Each slice is the point of coherence for its lines. It orders requests per line in its trackers, reads and updates the cache tags and the directory in one pipeline pass, and sends snoops to the host ports through its snoop engine. Misses and dirty victims go out through AXI4 memory ports. The block runs on one clock, 360 MHz in the reference flow, with one synchronous reset. APB shares the clock.

The ports, messages and the behaviour seen from outside are specified in the interface specification. These notes describe how the block meets it.

Units
-----

.. code-block:: text

      host ports (H)            slices (S)                         memory ports (M)
    +---------------+  req   +-------------------------------+
    | dmsc_host_port|------->| dmsc_request_router           |
    |  ingress req  |        +---------------+---------------+
    |  ingress rsp  |  ack/  | dmsc_slice    v               |  rd/wr  +-----------------+
    |  ingress data |  snprsp|  tracker <-> tag pipe         |-------->| dmsc_axi_master |--> AXI4
    |  egress snoop |<-------|  line buf    directory        |<--------|  ID free lists  |
    |  egress rsp   |<-------|  snoop eng   data array       |  fills  +-----------------+
    |  egress data  |<-------|  mem req (miss, victim, write table)
    +---------------+        +-------------------------------+
                              dmsc_regs (APB), dmsc_maint

Per host port
  ``dmsc_host_port`` holds ingress queues for requests, responses and data, each returning its own credits, and egress queues for snoops, responses and data, each spending credits that the host returns. The snoop path has its own queue and credits. A snoop that finds its egress queue empty goes from the crossbar straight to the port's output register. The request queue offers each slice the oldest request queued for it (see Request window). Line data reaches the port one cycle after its crossbar handshake (see Read data path). Responses leave their queue through a two-entry head stage, and the port registers its fence (see Timing, Host ports and router). A table of snoops outstanding at the host lets the port answer for a removed host. Beside the request window, a stride detector (``dmsc_prefetcher``) watches the host's reads and offers prefetches on a lane of their own (see Stride prefetcher).

Between ports, slices and memory
  ``dmsc_request_router`` arbitrates per slice, round-robin over the hosts that offer to it, into a two-entry queue per slice. A second arbiter per slice loads a one-entry prefetch register, which the slice takes only when the demand queue is empty. Crossbars carry snoops, responses and whole lines from slices to host ports, CompAck and snoop responses on two separate paths from host ports to slices, data beats by home ID, and memory reads, writes and returns between slices and memory ports. Every crossbar output arbitrates round-robin.

Per slice
  ``dmsc_tracker`` holds every accepted request until it completes. ``dmsc_tag_pipe`` runs one operation per cycle over the tag, RRPV and directory arrays. ``dmsc_directory`` encodes and decodes entries, adds and removes pointers, and picks directory victims. ``dmsc_data_array`` holds the lines in banked single-port RAMs with SECDED per 64-bit word. ``dmsc_snoop_engine`` fans a tracker's snoop job out to the hosts. ``dmsc_mem_req`` keeps the miss queue, the victim buffer, the pending-write table and the failed-write table.

Per memory port
  ``dmsc_axi_master`` allocates read and write IDs from free lists, keeps an ID table for out-of-order returns, and turns SLVERR and DECERR into poison.

Once
  ``dmsc_regs`` is the APB4 slave with configuration, error log, counters, interrupts and the class registers. ``dmsc_maint`` runs range flush and invalidate, directory scrub and host removal. ``dmsc_bandwidth_regulator`` keeps a token count per class and throttles the host ports of a class that has used its memory bandwidth.

Common blocks are the FIFO, the round-robin arbiter, the SECDED encoder and decoder, credit counters, a skid buffer, and the RAM wrappers. A RAM wrapper is a behavioral array in simulation. In synthesis, arrays over 4,096 bits map onto ASAP7 fakeram macros (single port) or fakeregfile macros (one read, one write), and smaller arrays are flops.

Slice pipeline
--------------

A request gets a tracker when it leaves the router, and the tracker's line buffer entry is reserved with it. The tag pipeline then takes one operation per cycle from three sources in priority order: tracker continuations (woken successors, write data, dirty snoop data, probe results), maintenance operations with a guaranteed share, and new requests.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - P0 issue
     - source arbitration, set and bank conflict check, victim buffer reservation
   * - P1 read
     - tag, RRPV and directory RAM read, tracker address compare starts
   * - P2 check
     - raw tag and directory compare with the SECDED syndrome in parallel, ordering check, recorded-way and pending-way masks
   * - P3 decide
     - coherence decision, next directory entry, cache and directory victims, snoop plan
   * - P4 write
     - tag, RRPV and directory write, data array command, snoop job and miss queue push
   * - P5 data
     - data array access
   * - P6 correct
     - bank select and data SECDED correction into the data array's read register
   * - P7 deliver
     - line to the tracker's line buffer, the send queue or the victim buffer, merged line to the bank write queue

These rules hold the pipeline together.

* Ordering. At P2 an operation compares its line with every tracker ordered on a line. If another tracker is ordered on the same line, the operation joins the tail of that chain and leaves with no effect. Chains wake in order, so requests to one line complete in arrival order. When a tracker completes in the cycle an operation chains behind it, that operation wakes in the next cycle.
* Set conflict. P0 holds an operation whose cache set or directory set matches an operation in P1 to P3. An operation therefore never reads state that an older one is about to write, and no bypass is needed.
* Bank conflict. The tag, RRPV and directory arrays are banked by set index, each bank a single-port RAM. P0 holds an operation whose bank is written by the operation in P3 this cycle.
* ECC replay. Tags are compared raw. A nonzero syndrome on any way makes the operation write the corrected entry and replay, which keeps the correction off the hit path.
* Pending ways. Every operation that will write the data array later without a new lookup (a miss fill, a WriteBack, a merged write) records its way as pending in its tracker. Victim choice skips pending ways and the ways outside the class's mask, and the mark is cleared when the array write is done. When no way is left, a read is served without allocating. Data of a later pass waits for a way and retries, as before, unless the class's mask is empty, in which case it is written around to memory.
* Data-only writes. Fill data and WriteBack data whose tag was written in the first pass go to the data array through a bank write queue, which writes any bank that P5 does not use in that cycle. Dirty snoop data and merged writes take a second pass.
* No stall after P0. Everything a pass can need (victim buffer entry, miss queue slot, snoop job slot) is reserved at P0 or held per tracker.

The line buffer of a slice is two 256-bit halves, each a one-read one-write RAM of one entry per tracker with byte mask and poison. A host beat writes one half, so no write mask is needed. P7 owns the write port in its cycle. A host beat or a fill is written in the cycle it arrives when the port is free, and otherwise waits in a skid.

The send scheduler reads a line from the buffer for a host only while that host's port has at least two free line slots and fewer than two of the host's lines wait in the slice output queue. Every host port publishes its line queue space to all slices, and each slice registers that view per tracker to keep the host select off the arbiter path. A line for a busy host therefore stays in the line buffer while lines for other hosts pass it, and the output queue holds lines that can leave. Three paths skip the buffer read:

* a hit goes from P7 to the output queue,
* a fill whose tracker waits for nothing else goes to the output queue in the cycle it is written to the buffer,
* a line read while the output queue is empty is offered to the crossbar in the cycle it is read, and queued only if the crossbar refuses it.

A fenced port has no egress credit but still empties its line queue, one line every two cycles, and drops the lines. Its space therefore stays open during a removal, the slices go on sending the removed host's read data, and no line is left queued when the host is enabled again.

Request window
--------------

A host port keeps its ``REQ_CREDITS`` requests in slots rather than a FIFO. Each slot holds the request, its slice and its opcode check, computed on the way in, and an age matrix records which slots are older than each other. Every cycle the window offers each slice the oldest legal request queued for it, and the router's arbiter at that slice chooses among the offers of all hosts. Several slices can take a request from one host in the same cycle, so a request for a busy slice no longer holds the later requests of its host.

Each host's requests reach a slice in the order the host sent them, because a slice is only ever offered its oldest request. One line always maps to one slice, so two requests of a host to one line stay in order. Requests of one host to different slices can be reordered, as the interface specification states under Ordering and races.

The oldest request overall is kept for the error path. An illegal request there holds back every new offer until its error response is queued, and a fenced port drops the oldest request every cycle. Slots freed in one cycle wait in a counter for their credits, which go back one per cycle as before.

The bandwidth throttle holds back only new offers, and a request takes its class with its first offer, so the slots hold no class (see Classes and bandwidth regulation). An offer that the router has not taken stays up with its payload and class until it is taken, and only the fence and an illegal oldest request drop it.

The router queues up to two requests per slice. A load needs only a free second entry, a register, and the second entry covers the cycle after the slice takes the head, so a queue refills without a bubble. The router also reports every host with a request in either entry, and a removal waits until its host has none. The arbitration at each slice stays round-robin over the hosts that offer to it.

We counted the cost from the RTL. The window keeps the FIFO's flops and adds an age matrix of ``REQ_CREDITS`` squared bits per port. Its offers need one ``REQ_CREDITS``-to-one select of the 53-bit request per slice and port, and the router's inputs grow from one offer per host to one per host and slice. The router adds one 53-bit request and its host per slice. The line crossbar adds the input registers described under Read data path, one 542-bit line per slice.

.. list-table::
   :header-rows: 1

   * - build
     - hosts x slices
     - offer select terms (1-bit AND-OR inputs)
     - age flops
     - router flops
     - line crossbar flops
   * - small
     - 4 x 2
     - 3,392
     - 256
     - 110
     - 1,084
   * - large
     - 16 x 8
     - 54,272
     - 1,024
     - 456
     - 4,336
   * - 64 hosts, one pointer (``WIDE``)
     - 64 x 2
     - 54,272
     - 4,096
     - 118
     - 1,084
   * - sixteen slices (``MANYSLICE``)
     - 6 x 16
     - 40,704
     - 384
     - 896
     - 8,672

The select terms grow with the product of hosts and slices, which the parameter range bounds at 64 x 16 (434,176 terms). That corner is not a shipped build and has not been built.

Read data path
--------------

The data array registers its read result. At P6 the bank output is selected by the registered bank, and every word is checked and corrected. The corrected line, its poison bits and each word's single-bit and double-bit flags and syndrome are registered at the end of P6. At P7 the pass merges that line with the line buffer row, which it reads at P6, writes the tracker's line buffer or sends a hit to the send queue, pushes a victim or a merged line, and reports its errors. Every consumer of the read therefore starts from a register, and the bank select and the check stay in a cycle of their own. The register costs a read hit one cycle (see Budgets), and the array still takes one read every cycle.

Nothing can change a line between its read and P7 that the pass would miss. The array is read at P5 as before, and the register only delays what the pass does with the result. A line with a queued bank write is never read, because the pass pushes its write in the cycle it leaves the pipeline and its tracker completes only after the write is done. The line buffer write at P7 is held off for a tracker whose snoop data has begun to arrive, so a snoop beat written at P6 or P7 is never overwritten. A victim or a write around the cache takes its write table entry at P7. A request for the same line enters P0 no earlier than the cycle its evicting pass reaches P4, so its miss reaches the memory request unit's lookup five cycles after that P4 or later, while the entry is in place from the fourth.

The line crossbar from the slices to the host ports moves a line's data in the cycle after its handshake. Each slice input has a register that takes the offered line whenever the slice offers one, and each host output selects, by the grant registered at the handshake, among those registers. A line read from the line buffer while the slice's send queue is empty is still offered in the cycle it is read, but the read data now ends in the crossbar's input register. The crossbar's arbitration works on the offer's host, which comes from registers, and no longer steers the line data in the same cycle.

The host port makes its send decision in the handshake cycle, from the crossbar's valid and its own credits, and registers it. When nothing is queued or arriving, beat 0 of a line taken in a cycle is driven in the next cycle from the crossbar's data through the port's beat multiplexer to the data output. The crossbar's input register thus stands in for the port's output register on that beat, and the beat leaves in the same cycle as before. Every other beat, beat 1 of such a line included, is loaded into the port's output register from the arriving data or the line queue. A line is queued only while it still has a beat to send.

On that beat the data output is driven through the crossbar's data select and the port's beat multiplexer, so the port's output delay must cover them. Synthesis of the host port alone (``make synth TOP=dmsc_host_port``, large build parameters, slow corner) met 360 MHz with 510 ps of worst slack, on the request credit return, and no data egress path was among its 20 worst paths. The crossbar and the slices were not in that run.

Directory
---------

An entry is I, shared with pointers, shared in broadcast mode, or exclusive with one owner. With ``POINTERS`` at or above ``HOSTS`` the pointer field is a sharer vector and broadcast never occurs.

Entries are allocated by ReadShared and ReadOwn. Each chain head whose line has an entry records that entry's set and way and passes the record to its successor when it completes. A head keeps its record until it completes, also when its own pass freed the entry, so the way cannot pass to another line while the head still works on it. When a set is full, the pipeline picks a victim among the ways that no tracker records, preferring invalid, then pointer-mode shared, then exclusive, then broadcast entries, with a rotating tie-break. An eviction tracker takes the victim's hosts and back-invalidates them, and the way goes to the request at once. The tracker also notes whether the victim was exclusive, so that a removed answer from its owner poisons the line. If every way is recorded, the eviction tracker joins the tail of the chosen way's chain, and when it reaches the head it takes the hosts, reserves the way for the waiting request and wakes it.

The pipeline model found one more case here. A way chosen for an eviction that joins a chain could be freed by a WriteBack ahead of it in that chain and taken by another line, and the eviction tracker, reaching the head, would then overwrite that line's entry. A way chosen this way is therefore held for the victim line until the eviction tracker reaches the head, and only a request for the victim line may allocate it meanwhile. The eviction tracker evicts whatever entry the victim line then holds in the way, reserves it for the waiting request, and the woken request records it from that edge on. A tracker that receives the completion hand-off also receives the completing tracker's recorded way, and a tracker with a cache fill completes only after the bank write queue has written the fill.

Adding a sharer to an entry whose pointers are all used starts an overflow probe. The read is answered at once, the requester stays in its tracker, and SnpData goes to the named hosts. Hosts that answer I are removed, and only if every named host still holds the line does the entry move to broadcast mode.

Trackers come from three pools: requests, evictions (``EVICT_TRACKERS``) and maintenance (``MAINT_TRACKERS``). An eviction never waits for a request tracker and maintenance never holds an eviction tracker. A request that finds no free eviction tracker at P3 retries when one frees, and waiting requests are woken in order.

The directory is written in the first pass, before any snoop leaves. Hosts being invalidated or probed stay named by their tracker until they answer.

Snoops and completion
---------------------

A tracker counts snoop responses against its number of targets. A response that says data follows adds an expected data message, and the snoop phase ends when the count reaches zero and the expected data has arrived. Only an exclusive owner can be dirty, so at most one snoop returns data. Dirty snoop data is forwarded to the requester and written into the cache as dirty before the tracker completes, or written around to memory when the requester's class has an empty way mask (see Classes and bandwidth regulation). A snoop phase that brings no dirty data and no probe result needs no second pass.

A snoop that crosses a WriteBack is answered from the host's writeback buffer. The snooping tracker completes and the directory no longer names the host, so the WriteBack, chained behind it, gets WbCancel. A directory eviction that races a WriteBack resolves the same way, because the eviction tracker is ordered on its victim line.

Memory side
-----------

``dmsc_mem_req`` keeps a miss queue with one entry per tracker, a victim buffer of ``VICTIM_LINES`` lines with byte strobes, a pending-write table of ``WRITE_TABLE`` addresses, and a failed-write table of ``FAILED_TABLE`` addresses. A write's data leaves the victim buffer when the AXI master accepts it, and its address stays in the pending-write table until the write response. At most one write per line is outstanding, and a read or write to a pending line waits for that response. A failed write moves its address to the failed-write table, and reads of that line return poison until a full-line write succeeds, a host writes the whole line into the cache, or software releases the table.

The pending-write table picks the next write to issue round-robin over its entries. The grant is registered as a one-hot vector and becomes the issued entry one cycle later, and the round-robin pointer follows the registered grant. A write therefore leaves the table two cycles after it becomes ready, at one write per cycle.

Each AXI master has up to ``AXI_READS`` reads and ``AXI_WRITES`` writes outstanding, single-beat 512-bit bursts, and ``wuser``/``ruser`` carrying poison per 64-bit word.

Classes and bandwidth regulation
--------------------------------

Hosts are grouped into ``CLASSES`` classes. A class limits the cache ways that its misses allocate and the memory bandwidth that its requests use. The interface specification gives the behaviour (Classes, Way partitioning and Bandwidth regulation). These notes give the design, and the slice notes give the pipeline detail. With the registers at their reset values every class may use every way and no class is regulated, so no pass and no request behaves differently from before.

Class stamp
~~~~~~~~~~~

``dmsc_regs`` holds a class field per host and drives it out as ``host_class``. Each host port registers its own field. The port keeps, per slice, an offer flag and the class latched with the offer. An offer whose flag is clear carries the port's class register. In the cycle in which an offer is first made, the flag is set and the class latched, so a request takes its class in the cycle of its first offer. A marked offer carries the latched class. The request slots hold no class, so requests still queued always take the host's current class. A class write with its access phase in cycle n reaches the registers' field at the end of n and the port's register at the end of n + 1, so offers first made from cycle n + 2 take it. The class then travels with the request through the router. The router's slice queues carry it beside the host, and the slice takes it as ``s_req_class``. The tracker keeps it for the life of the transaction, and every pass of the tracker, replays included, reads it from there. An eviction tracker copies the class of the request whose pass allocated it at P4.

Way masks
~~~~~~~~~

``dmsc_regs`` drives every class's mask as ``class_way_mask``, class c in bits ``c*CACHE_WAYS +: CACHE_WAYS``. Each slice registers the whole table once as its own copy. At P2 a pass selects its class's mask from that copy (a ``CLASSES``-to-one select of ``CACHE_WAYS`` bits), ANDs it with the inverse of the pending-way mask that P2 already forms, and registers both the selected mask and the result, the allowed ways. P3 uses the allowed ways where it used the non-pending ways, for the victim choice and to find the SRRIP age step. It adds the age step to every way of the registered mask, pending or not, where before it added it to every way. P3 cannot rebuild the mask from the allowed ways, because a pending way's mask bit is lost there, so both are registered. The decision gains no logic level. The hit compare does not look at the mask. Maintenance passes take every way as allowed. The pass reads its class from the tracker array by its tracker index at P1, not through the P0 source select.

The pass that makes the request's cache decision sets a no-allocate flag in its tracker when it misses and its class's mask is empty. Replays and the rerun passes (the deferred-eviction pass and the lost-directory-state pass) make no cache decision and never set it. When the mask holds ways but all of them are pending, the flag stays clear and the release behaviour is kept: a read is served without allocating, and an update pass that misses replays until an allowed way frees. A later pass of a tracker whose flag is set, or whose class's mask is empty at that pass, and that must place data, takes the update pass's existing write-around path, which already writes a WriteNoSnoop merge that misses to memory, with full strobes. The victim buffer entry that it needs is reserved at P0 like every update pass's token, so nothing stalls after P0. The tracker completes only after its write is in the pending-write table, so it holds its place in the line's chain until then, and the table's address check makes the next read of the line wait for the write response.

Charges
~~~~~~~

P4 counts the memory lines that a pass issues (a miss read, a dirty victim, a write-around, a refetch, or the write-back of a tag with a lost state) from the decision that P3 registered, with the class that the pass read at P1. The slice registers it once more at its boundary as ``charge_valid``, ``charge_class`` and ``charge_lines``. A pass issues at most two lines, so two bits are enough, and one pass per cycle gives one charge per cycle. Maintenance passes charge nothing.

Regulator
~~~~~~~~~

``dmsc_bandwidth_regulator`` sits in the top. Per class it keeps the token count, the throttle register and the 48-bit count of charged lines.

* Sum. For each class a tree adds the ``charge_lines`` of the slices whose ``charge_class`` names it, and the sum (at most ``2 * SLICES``) is registered. This is the one stage of the tree.
* Count. In the next cycle ``count + rate``, ``burst * 1024`` and the two differences with ``1024 * sum`` are formed in parallel, the smaller of the first two is taken, and the result is clamped at the floor. ``1024 * sum`` is a shift, so only the bits above bit 9 are subtracted. The count and the throttle register are written at the same edge, and the throttle is set exactly when the new count is negative. A disabled class loads ``burst * 1024`` instead.
* First enabled update. A register per class records that the last update was disabled. While it is set, ``burst * 1024`` of the current burst takes the place of ``count + rate``, so a write that enables a class with a new burst starts it from the new burst. This is one select on a term that is already formed.
* Lines. The registered sum is added to the class's 48-bit count in the same cycle, enabled or not. ``class_counter_clear`` zeroes the 48-bit counts and leaves the sum register alone, so a charge that arrives in the cycle of the clear is kept and every earlier one is discarded, as the event counters do.
* Reset. Every count is set to the reset burst of 64 lines, every throttle is cleared and every disabled bit is set, so the first enabled update after a reset also starts from the burst in force.

Laid out alone, the regulator meets 360 MHz with 542 ps of setup slack at the slow corner at the layout build's 2 slices and 4 classes, and with 481 ps at 16 slices and 16 classes (see the README's Layout section).

The count resets to zero. Every class is disabled after reset, so it holds a full burst from the next cycle. Laid out alone at 16 slices and 16 classes the regulator meets 360 MHz with 488.6 ps of setup slack at the slow corner (see the README's Layout section).

The top keeps one register per host that holds ``throttle`` of the host's current class, and drives it into the host port. It selects the throttle with ``host_class`` from the registers, so it follows a class write from cycle n + 2, the same cycle as the port's class register. A request that would become a new offer is held while ``throttle`` is high, and a marked offer stays until the router takes it. The flags clear when the router takes the offer, when the fence drops the request, and while the oldest request is illegal.

The release port already holds every offer while its oldest request is illegal (``req_offer_open``), until that request's Error response enters the port's response queue and the head is dropped. We keep this hold. It clears the offer flags, so each request held by it is offered anew afterwards under the throttle and the class that stand then. The host port checker's assertion that an offer stays, with its request and class, until the router takes it allows exactly two exceptions besides reset: the fence, and an illegal oldest request whose Error response has not yet entered the response queue.

From a charge in the slice's output register in cycle n, the sum is registered at the end of cycle n, the count and throttle at the end of cycle n + 1, the per-host register at the end of cycle n + 2, and the port holds its next offer in cycle n + 3, the figure that the interface specification gives. Release takes the same path. A count that returns to zero or above in the update at the end of cycle m clears the throttle register at that edge and the per-host register at the end of m + 1, so the port may offer again in cycle m + 2. For a disable written with its access phase in cycle n, the update is at the end of n + 1, and offers resume in cycle n + 3.

Unit ports
~~~~~~~~~~

These ports are added to the existing units. Widths use ``DMSC_CLASS_W`` (4), ``DMSC_CHARGE_LINES_W`` (2), ``DMSC_BW_RATE_W`` (11) and ``DMSC_BW_BURST_W`` (12) from ``dmsc_defs.vh``, sized for the top of the range on every build.

.. list-table::
   :header-rows: 1

   * - unit
     - port
     - dir
     - width
     - meaning
   * - ``dmsc_regs``
     - ``host_class``
     - out
     - ``HOSTS * DMSC_CLASS_W``
     - class field of each host
   * -
     - ``class_way_mask``
     - out
     - ``CLASSES * CACHE_WAYS``
     - way mask of each class
   * -
     - ``bw_enable``
     - out
     - ``CLASSES``
     - regulation enable of each class
   * -
     - ``bw_rate``
     - out
     - ``CLASSES * DMSC_BW_RATE_W``
     - rate of each class, 1 to 1,024 as stored
   * -
     - ``bw_burst``
     - out
     - ``CLASSES * DMSC_BW_BURST_W``
     - burst of each class, in lines
   * -
     - ``class_counter_clear``
     - out
     - 1
     - the event counter clear pulse
   * -
     - ``class_lines``
     - in
     - ``CLASSES * 48``
     - charged-line count of each class
   * - ``dmsc_host_port``
     - ``host_class``
     - in
     - ``DMSC_CLASS_W``
     - the host's class field
   * -
     - ``throttle``
     - in
     - 1
     - registered throttle of the host's class
   * -
     - ``m_route_class``
     - out
     - ``SLICES * DMSC_CLASS_W``
     - class of each slice's offer
   * - ``dmsc_request_router``
     - ``s_req_class``
     - in
     - ``HOSTS * SLICES * DMSC_CLASS_W``
     - class of each host's offer to each slice
   * -
     - ``m_req_class``
     - out
     - ``SLICES * DMSC_CLASS_W``
     - class of the request at the head of each slice queue
   * - ``dmsc_slice``
     - ``s_req_class``
     - in
     - ``DMSC_CLASS_W``
     - class of the request, beside ``s_req_host``
   * -
     - ``class_way_mask``
     - in
     - ``CLASSES * CACHE_WAYS``
     - way masks, registered once in the slice
   * -
     - ``charge_valid``
     - out
     - 1
     - a pass issued memory lines, registered
   * -
     - ``charge_class``
     - out
     - ``DMSC_CLASS_W``
     - class charged
   * -
     - ``charge_lines``
     - out
     - ``DMSC_CHARGE_LINES_W``
     - lines charged, 1 or 2
   * - ``dmsc_bandwidth_regulator``
     - ``charge_valid``, ``charge_class``, ``charge_lines``
     - in
     - per slice
     - the slices' charges, concatenated by slice index
   * -
     - ``bw_enable``, ``bw_rate``, ``bw_burst``, ``counter_clear``
     - in
     - per class
     - limits from the registers
   * -
     - ``throttle``
     - out
     - ``CLASSES``
     - registered, high while the count is negative
   * -
     - ``class_lines``
     - out
     - ``CLASSES * 48``
     - charged-line counts

The register block, the slice and the regulator take a new parameter ``CLASSES``, and the top sets it to ``DMSC_CFG_CLASSES``. The host port and the request router need none, because the class field is ``DMSC_CLASS_W`` bits wide on every build. The request the host port offers carries its class to the router, and the router to the slice.

State added
~~~~~~~~~~~

We counted the registers from the design above, not from a synthesized netlist.

.. list-table::
   :header-rows: 1

   * - where
     - registers
     - large build
   * - each slice
     - mask copy ``CLASSES * CACHE_WAYS``, selected mask and allowed ways at P3, class and no-allocate flag per tracker, charge fields at P4 and at the boundary
     - 256 + 32 + 640 + 14, about 940
   * - each host port
     - class register, and per slice an offer flag and the class latched with the offer
     - 4 + 8 x 5, 44
   * - router
     - a class field per queue entry
     - 64
   * - top
     - one throttle register per host
     - 16
   * - regulator
     - per class a 24-bit count, the throttle, the disabled bit of the last update, a 48-bit line count and the registered sum
     - 16 x 79, about 1,260
   * - registers
     - host class fields, masks, limits and the 16-bit shadows of the line counts
     - 64 + 256 + 384 + 256, 960

The large build adds about 10,500 registers in all, under 2% of its 538,000.

Stride prefetcher
-----------------

The interface specification gives the behaviour (Prefetch). A detector at each host port sees its host's stream before the slice hash spreads it, because consecutive lines go to different slices and no slice sees a constant stride. Its prefetches reach the slices on a lane of their own and enter a slice only in a cycle that demand leaves idle. In the slice a prefetch is a request tracker with opcode 6 and a pass that allocates like a read miss and touches no directory entry. With every ``PREFETCH_ENABLE`` bit clear no detector trains or offers, the router's prefetch registers stay empty, and no pass behaves differently from before. The detector in the host port, the router's prefetch lane, the registers and the memory side (the memory request unit's prefetch bit and read handover, the read crossbar, the AXI master and the error log) are built, each with its unit test.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - prefetch work
   * - ``dmsc_prefetcher`` (new, one per host port)
     - stream table, rotating pointer, the three-stage training pipeline, the 4-entry queue with its head age, and the offer to the head's slice
   * - ``dmsc_host_port``
     - instantiates the detector beside the request window when ``PREFETCH_STREAMS`` is above zero, and feeds it every request the window accepts
   * - ``dmsc_request_router``
     - per slice a second round-robin arbiter over the prefetch offers, a one-entry prefetch register with its age and drop conditions, and a 2:1 select after the demand queue's head register
   * - ``dmsc_slice``
     - the tracker budget, the P0 prefetch slot, the P2 drop, the P3 prefetch decision, the poisoned-fill pass and the prefetch events (see the slice notes, Prefetch)
   * - ``dmsc_axi_master``
     - a prefetch bit per read ID, so an ``rresp`` error on a prefetch read is reported with the prefetch flag
   * - ``dmsc_regs``
     - ``PREFETCH_ENABLE``, ``PREFETCH_CONFIG`` with its clamps and the region write pulse, ``PARAM3`` fields, and the nine counters behind sum trees

Detector
~~~~~~~~

The detector processes one access per cycle in three stages, so the outcome equals the one-at-a-time steps of the interface specification.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t, compare
     - the access's region base, masked by the region code, is compared with every entry's last line. The entry that the access in the update stage is writing is masked from the compare and replaced by a compare with that access's own region, so a back-to-back access to the same region finds the entry that the access ahead of it is creating or updating. The one-hot match and the access are registered
   * - t + 1, update
     - the matched entry, or the entry at the rotating pointer, is read, the signed difference of offsets is formed, and the entry and the pointer are written at the end of the cycle. The up to four candidates, the count n and each candidate's slice, hashed here with the demand hash, are registered
   * - t + 2, push
     - the candidates that fit in the room at the start of the cycle are written into the queue at the end of it, and the rest are counted as port drops

An access in the update stage reads the table after the previous access has written it, so only the match needs forwarding, never an entry. Degree and distance are read in the update stage. The head's offer, its class register and its age are registers, so ``m_pf_valid`` depends only on them and on the enable, fence, region write and throttle inputs. A cycle that is not enabled clears the table, the pointer, both stage registers and the queue.

An entry holds 71 bits: valid, a 42-bit last line, a 7-bit stride, a 6-bit ahead and a 15-bit last asked offset (a 2 MiB region has 32,768 lines). A queue entry holds the line and its slice.

Router
~~~~~~

Each slice's router path keeps its demand queue as it is. Beside it a round-robin arbiter over the hosts' prefetch offers for the slice loads a one-entry register with the line, host, class and a 4-bit age. The register loads when it is empty, when the slice takes it, or when it drops its entry in the same cycle. The slice's request input is driven by one 2:1 select after the demand queue's head register: the head when its valid is set, the prefetch register otherwise, with opcode 6 and rid 0. The select is steered by the head's valid, a register, so demand gains no cycle and no arbitration depth. The router also sends a prefetch bit with the request, set when the select gives opcode 6. The slice's tracker budget and allocation read this bit rather than decode the opcode, because each opcode bit loads the opcode register of every tracker entry and is too late for the allocation enable at 360 MHz. The register's drop conditions come from registers too: its age, ``host_enable`` and the host's ``PREFETCH_ENABLE`` bit, and the regulator's throttle of the entry's class, selected by the stored class. ``host_held``, which the removal drain waits on, still looks only at the demand queue.

Slice
~~~~~

The slice notes give the stage plan. In short, a prefetch takes a free request tracker like demand only while the slice's prefetch count is below ``PREFETCH_TRACKERS``, waits in a slot of its own that P0 serves only when no other source offers, is dropped at P2 instead of chaining, and at P3 is either dropped or allocates a way in the PREFETCHED state at RRPV 3 with a memory read. Its tracker completes when the fill is written into the data array. An operation offered at P0 kills the prefetch passes in P1 to P3 that it conflicts with instead of waiting on them, and a read that finds the prefetch as its line's tail with the fill still outstanding takes the prefetch's way and read over. The memory read carries a prefetch bit through the memory crossbar to the AXI master's ID table.

Unit ports
~~~~~~~~~~

``dmsc_prefetcher`` is in ``rtl/host/dmsc_prefetcher.v``, listed in ``rtl/host/host.f``. Its parameters are ``STREAMS`` (``DMSC_CFG_PREFETCH_STREAMS``, 1 or more) and ``SLICES`` (``DMSC_CFG_SLICES``).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - block clock, synchronous reset, active high
   * - ``prefetch_enable``
     - in
     - 1
     - this host's ``PREFETCH_ENABLE`` bit
   * - ``host_enable``
     - in
     - 1
     - this host's ``HOST_ENABLE`` bit
   * - ``fence``
     - in
     - 1
     - the port is fenced for removal
   * - ``region_code``
     - in
     - 4
     - ``PREFETCH_CONFIG.REGION``, 0 to 9
   * - ``region_write``
     - in
     - 1
     - one-cycle pulse, the region field was written
   * - ``degree``
     - in
     - 3
     - 1 to 4
   * - ``distance``
     - in
     - 6
     - 1 to 32
   * - ``host_class``
     - in
     - ``DMSC_CLASS_W``
     - the host's current class
   * - ``throttle``
     - in
     - 1
     - the host's class is throttled
   * - ``s_train_valid``
     - in
     - 1
     - the port accepted a request from its host this cycle
   * - ``s_train_op``
     - in
     - ``DMSC_REQ_OP_W``
     - its opcode
   * - ``s_train_la``
     - in
     - ``DMSC_LA_W``
     - its line address
   * - ``m_pf_valid``
     - out
     - ``SLICES``
     - offer of the queue head to the slice that the slice hash gives, at most one bit set
   * - ``m_pf_ready``
     - in
     - ``SLICES``
     - the router takes the offer this cycle
   * - ``m_pf_la``
     - out
     - ``DMSC_LA_W``
     - line address of the offer
   * - ``m_pf_class``
     - out
     - ``DMSC_CLASS_W``
     - class of the offer, taken from ``host_class`` in the first cycle of the offer and held while it stands
   * - ``issued``
     - out
     - 1
     - the head was taken this cycle
   * - ``dropped``
     - out
     - ``DMSC_PF_DROP_W``
     - prefetches dropped at the port this cycle, 0 to 5

The other units gain these ports.

.. list-table::
   :header-rows: 1

   * - unit
     - ports
   * - ``dmsc_regs``
     - parameters ``PREFETCH_STREAMS`` and ``PREFETCH_TRACKERS`` for ``PARAM3``. Out ``prefetch_enable`` (``HOSTS``), ``pf_region``, ``pf_region_write``, ``pf_degree``, ``pf_distance``. In the per-source event counts of the nine counters: ``pf_issued`` (1 bit per host), ``pf_drop_port`` (``DMSC_PF_DROP_W`` per host), ``pf_drop_router`` (1 bit per slice), ``pf_drop_slice``, ``pf_drop_order`` and ``pf_filled`` (2 bits per slice), ``pf_drop_outcome``, ``pf_useful`` and ``pf_unused`` (1 bit per slice)
   * - ``dmsc_host_port``
     - parameter ``PREFETCH_STREAMS``. In ``host_enable``, ``prefetch_enable``, ``pf_region``, ``pf_region_write``, ``pf_degree``, ``pf_distance``. Out ``m_pf_valid`` (per slice), ``m_pf_la``, ``m_pf_class``, in ``m_pf_ready`` (per slice), out ``pf_issued``, ``pf_dropped``. The detector takes the port's registered fence and registered class
   * - ``dmsc_request_router``
     - parameter ``CLASSES``. In ``s_pf_valid`` (per host and slice), ``s_pf_la`` and ``s_pf_class`` (per host), out ``s_pf_ready`` (per host and slice), in ``prefetch_enable`` (``HOSTS``) and ``class_throttle`` (``CLASSES``), out ``pf_drop`` (``SLICES``)
   * - ``dmsc_slice``
     - out the counts ``pf_drop_slice``, ``pf_drop_order`` and ``pf_filled`` (2 bits each) and the pulses ``pf_drop_outcome``, ``pf_useful`` and ``pf_unused``, registered at the boundary like the other events, and ``m_mrd_prefetch`` beside the memory read address
   * - ``dmsc_mem_req``
     - in ``s_miss_prefetch`` beside the miss, out ``m_mrd_prefetch`` beside the memory read address. In ``s_handover_valid``, ``s_handover_from`` and ``s_handover_to`` (tracker indices), out ``m_fill_origin`` beside ``m_fill_tracker`` (see Read handover)
   * - ``dmsc_mem_xbar_read``
     - in ``s_slice_rd_prefetch`` (``SLICES``), out ``m_port_rd_prefetch`` (``MEM_PORTS``), carried with the read's tag
   * - ``dmsc_axi_master``
     - in ``s_rd_prefetch`` beside the read address, kept in the read ID table. Out ``error_prefetch``, high with ``error_read`` when the failed read was a prefetch
   * - ``dmsc_error_log``
     - in ``mem_error_prefetch`` (``MEM_PORTS``), which ``dmsc_regs`` passes through from the memory ports. It sets bit 12 of the info word in a type 8 record only

Read handover
~~~~~~~~~~~~~

When a read takes over a prefetch, the slice names the prefetch's tracker (from) and the read's tracker (to) on the handover input of the memory request unit. The memory tag stays the index of the tracker that sent the read, so the unit redirects the fill itself. A table with one entry per tracker holds the target from the handover until that fill is taken. A return looks the table up as it enters the fill stage, and a fill already in the fill stage or the output stage compares its origin with the handover of the cycle and registers the result. The fill is therefore offered to ``to`` from the cycle after the handover on, even while it is already on offer. The slice holds the prefetch's fill back in the handover's own cycle, so the compare stays off the fill output, which reaches the tracker entries. ``m_fill_origin`` keeps the index of the tracker that sent the read, and equals ``m_fill_tracker`` for a fill that was not handed over. Only ``m_fill_tracker`` may change while a fill waits for ``m_fill_ready``.

The output path of ``m_fill_tracker`` gains one 2:1 select between registered targets, and no cycle. The table holds a valid bit and a tracker index per tracker. At the large build's 128 trackers, ``make synth TOP=dmsc_mem_req`` gives 42,350 cells and 8,705 registers against 38,100 and 7,648 on commit 2335b74, with no failing endpoint in either. The worst slack is 247.5 ps against 93.8 ps, on the same path from the read candidate's address into the miss queue, whose slack moves between runs. The handover inputs reach ``m_fill_tracker`` through 6 levels with 1,248.7 ps of slack under the port delays.

The unit relies on these rules, and its checker asserts them:

* a handover names a read that is outstanding, or sent in the same cycle, and not yet handed over,
* ``to`` has no read of its own and is not the target of another handover,
* the ``from`` tracker sends no new miss until the handed-over fill has been taken,
* the fill of ``from`` is not taken in the cycle of its handover.

The third rule matters because the miss address and the memory tag are indexed by tracker, so a new read of that tracker would be taken for the old one. The slice must keep the prefetch's tracker index out of use until ``m_fill_origin`` shows its fill taken, even where the tracker itself is freed earlier.

State added
~~~~~~~~~~~

We counted the registers from the design above, not from a netlist.

.. list-table::
   :header-rows: 1

   * - where
     - registers
     - large build
   * - each host port
     - 8 entries of 71 bits, the pointer, the compare and update stage registers with four candidates and their slices, a 4-entry queue of line and slice, the head age and the offer's class
     - 568 + 3 + 300 + 184 + 10, about 1,070
   * - router
     - per slice a prefetch register with line, host, class, age and valid
     - 8 x 56, 448
   * - each slice
     - a prefetch flag per request tracker and the budget bit, the P0 slot of ``PREFETCH_TRACKERS`` entries of tracker index, host, line and acceptance stamp, the kill and takeover registers of the tag pipeline, and the event registers
     - 108 + 1 + 16 x 58 + 40 + 10, about 1,090
   * - registers
     - enables, configuration, nine 48-bit counters with 16-bit shadows
     - 64 + 13 + 576, about 650

The large build adds about 27,000 registers in all, about 5% of its 538,000. The AXI masters' ID tables gain one bit per read ID.

Budgets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - target
     - how the design meets it
   * - no cycle on the hit path
     - the detector sits beside the request window, not in front of it. The router adds one 2:1 select after its head register, steered by the head's valid. The slice's P0 slot is served only when no other source offers, and the prefetch decision sits beside the read-miss decision at P3. A demand request that meets a prefetch pass in P1 to P3 can still wait on a set conflict or miss the new-request stage's skip, as behind any pass, but an unloaded hit takes 12 cycles as before
   * - no cycle on the two-host ownership path
     - a ReadOwn never waits for a prefetch at the router or at P0, and a prefetch of the line that the ownership race is on is dropped at P2 or P3
   * - demand trackers
     - demand keeps at least the request trackers less ``PREFETCH_TRACKERS`` in every slice, 104 of 108 in the large build, so 8 x 104 against the 576 lines in flight of the trackers and memory budget
   * - regulator bounds
     - the router drops a prefetch of a throttled class from the regulator's throttle register, a cycle before the ports gate demand, so only prefetches already past the port at a charge can enter a slice after it (interface specification, Prefetch, Bounds)
   * - removal
     - ``host_held`` covers demand only, and every prefetch of the host at the port or the router is dropped from the fence
   * - no streams confirmed by uniform random reads, prefetches under 1% of demand reads, and 70% bandwidth on the large build with prefetching on
     - a stream needs three reads in one region at two equal strides in a row. Not yet measured
   * - a cold sequential stream from one host at least 75% served without its own memory read, and 1.5 times the lines per cycle of prefetching off
     - the design review's estimate is about 0.46 lines per cycle against 0.28, because a prefetch leads its demand by one read window's latency. Not yet measured

Budgets
-------

.. list-table::
   :header-rows: 1

   * - target
     - budget
   * - read hit, unloaded, acceptance to first data beat, 16 cycles or fewer
     - ingress 1, router 1, P0 to P7 8, send and crossbar handshake 2, and beat 0 leaves from the crossbar's input register in the next cycle, so the first beat leaves in cycle 12
   * - 70% of aggregate host-port bandwidth, uniform random ReadShared, 90% hits, large build
     - 16 ports at one 256-bit beat per cycle carry 8 lines per cycle, so 70% is 5.6 lines per cycle, or 0.7 per slice. Reads and misses take one pass each, so the pipeline runs at about 0.7 and conflict stalls must stay under about 0.25 of cycles. Each read returns a CompAck and each directory eviction about one snoop response, so CompAck and snoop responses use separate paths into each slice, each taking one message per cycle. Each host port offers every slice its own oldest request, so no request waits behind one for another slice
   * - zero broadcast snoops while no line has more than ``POINTERS`` sharers
     - broadcast happens only after an overflow probe finds every pointer live
   * - all hosts ReadOwn one line, each within ``HOSTS`` x 40 cycles of acceptance, memory unloaded
     - one ownership handoff (wake, pass, SnpInv out, host answer, snoop data in, data forward, CompAck back) stays under 35 cycles. At two hosts the first request's miss and one handoff must fit in 80 cycles
   * - trackers and memory
     - 72 lines in flight per port at 200 ns is 576 for 8 ports, against 8 x 108 request trackers
   * - no cycle on the hit path or the ownership path at reset values
     - the mask is selected at P2 and registered with the pending ways, so P3 keeps its depth and the hit compare is unchanged. The throttle is a registered input ANDed into the host port's offer, and it is low at reset values. The class takes no stage at the port, the router or the slice, because a new offer takes the port's class register through a select
   * - a charge throttles the ports within four cycles
     - slice output register, regulator sum, count and throttle, per-host register, port gate in the third cycle after the charge leaves the slice
   * - over W cycles a regulated class moves at most R x W / 1,024 + B + lines in flight
     - the count is taken down by every charged line and refilled by R a cycle up to B. Lines in flight are bounded by the requests past the port, at three lines each plus one for each lost tag state their passes write back, and by what the ports accept in the four cycles of the throttle path
   * - the regulator's count update in one cycle
     - one 24-bit three-input add and a 14-bit subtract in parallel, a compare, and a clamp. Not yet synthesized
   * - timing at 360 MHz
     - a stage holds about 18 levels of logic (2.5 ns at the slow corner). The tracker address compare spans P1 and P2, and victim choice uses masks computed in P2. The measures that keep paths within a stage are listed in Timing below. The slice hash sits between the request input and the host port's request queue and takes at most six levels of two-input XOR (two slices), or three levels and a 256-entry table for other counts. The host port of the large build alone (``make synth TOP=dmsc_host_port``) meets timing with 624 ps of slack, and no hash path is among its 20 worst

Ownership handoff latency
-------------------------

The two-host case of the ownership target is the tightest: hosts 0 and 1 send ReadOwn to a line that misses in the same cycle, so the second request waits for the whole miss of the first and then for one handoff. We traced one run of ``make test-one TEST=small/ownership_contention`` (seed 1) with monitors bound to the host ports, the slice and the memory ports in a local build. The table counts cycles from the acceptance of both requests at their host ports. Request A is the one the router takes first and B is its successor. The middle column is the same run after the first changes below, and the last one after the CompAck hand-off.

.. list-table::
   :header-rows: 1

   * - hop
     - ends when
     - first trace
     - after the first changes
     - now
   * - port ingress
     - A leaves the request queue for the router
     - 1
     - 1
     - 1
   * - router
     - the slice accepts A
     - 1
     - 1
     - 1
   * - first pass of A
     - the miss is decided at P4
     - 5
     - 5
     - 5
   * - memory request
     - the read leaves on AXI
     - 5
     - 5
     - 5
   * - AXI
     - the read data returns (memory model, unloaded)
     - 40
     - 40
     - 40
   * - fill
     - the line is written to the line buffer
     - 6
     - 4
     - 4
   * - data egress to A
     - beat 1 reaches host A
     - 6
     - 3
     - 3
   * - CompAck return
     - A completes in the slice
     - 4
     - 4
     - 4
   * - successor pass
     - B's pass decides SnpInv at P4
     - 6
     - 6
     - 4
   * - snoop out
     - SnpInv reaches host A
     - 4
     - 2
     - 2
   * - snoop answer
     - host A sends SnpResp and beat 0
     - 1
     - 1
     - 1
   * - snoop data in
     - beat 1 is written to the line buffer
     - 4
     - 3
     - 3
   * - data out to B
     - beat 1 reaches host B
     - 6
     - 4
     - 4
   * - B's CompAck
     - host B retires the request
     - 1
     - 1
     - 1
   * - total
     - bound 80
     - 90
     - 80
     - 78

The first changes removed ten cycles:

* A fill whose tracker waits for nothing else goes to the send queue in the cycle it is written to the line buffer, while the bank write queue writes it into the array (2 cycles).
* The line buffer takes fills from the memory request unit without a second skid, and the memory request unit offers a fill straight from its fill stage when its skid is empty (2 cycles).
* A line that finds the host port's line queue empty sends beat 0 from the crossbar (1 cycle on each of A and B).
* A snoop job that finds the snoop engine idle goes straight to its head, and a snoop that finds the host port's snoop queue empty goes straight to the output register (2 cycles).
* Host beats are written to the line buffer in the cycle they arrive when the write port is free (1 cycle).
* A line read from the line buffer while the send queue is empty is offered to the crossbar in the cycle it is read (1 cycle).

The CompAck hand-off then removed two more from the successor pass. B is woken in the cycle A's CompAck reaches A's tracker rather than in the cycle after, when A completes, and it is loaded as the continuation candidate at once instead of waiting a cycle for the arbiter's registered pick (see the slice notes, Chains). The last column comes from the test's own trace (``small/ownership_contention`` run with ``+verbose``), which shows the host port and memory port events: the request at cycle 673, AR at 685, R at 725, beat 1 at host A at 732, SnpInv at host A at 742, beat 1 at host B at 750 and B's CompAck at 751. The CompAck return and snoop out hops are not changed by the hand-off, so the successor pass is what remains of the ten cycles from beat 1 at host A to SnpInv at host A. The wide, full-map and one-slice builds also take 78 cycles (``make test-one TEST=wide/ownership_contention``, ``fullmap/ownership_contention`` and ``oneslice/ownership_contention``).

The response path was registered in the same change (see Timing). Responses do not take part in this handoff, because ReadOwn is answered with data, so it adds no cycle here.

Each new path starts at a register and adds a multiplexer or a gate to an existing one, and we counted levels by hand. The longest was the read offer, which took the line buffer's read data, under the crossbar's arbitration, through the crossbar and the host port's beat multiplexer into the port's output register in one cycle. The line crossbar now registers the data at its slice inputs and moves it one cycle after the handshake (see Read data path). The read offer ends in that register, and the crossbar's data select and the port's beat multiplexer follow it in the next cycle under selects that were registered in the handshake cycle. Beat 0 of a line that finds the port idle is driven from the crossbar's input register to the data output, so the register has moved back rather than a cycle being added, and the trace above is unchanged. The bound is now met with two cycles to spare, so a third cycle added on this path would break it.

Timing
------

The block is timed at the ASAP7 slow corner with a 2778 ps clock (360 MHz), and a fifth of the period is taken outside the block at each port. Slack is reported before buffering repair, with ideal clocks and wires estimated by fan-out. Synthesis folds the failing endpoints, and the 2,000 worst, into groups that share a start and an end register (``failing_groups.txt`` and ``worst_groups.txt`` in the synthesis folder). We aim for 100 ps of slack on each group, because the figure of one slice moves by up to 200 ps between unrelated changes.

We time three builds:

* ``make synth TOP=dmsc_slice`` times one slice of the large build in about 3 GB and two to three processor minutes. We iterate on this one.
* ``make synth`` times the whole large build in 10 to 13 GB and 11 to 13 processor minutes.
* ``make gate-reset`` synthesizes the whole layout build with the same script and corner.

In a slice alone the inputs arrive a fifth of a period late and port-to-port paths take both budgets. In the large build the crossbars' output registers drive the same inputs with the whole period.

The large build keeps the slice as a block and builds it apart, because the flat design needs more than 20 GB. Logic is not optimized across a slice's ports, and paths that cross them are timed against an estimate of the border. Each slice takes its index on the input ``slice_index``, which ``dmsc_top`` ties to the slice's number, and synthesis builds the one slice module once. As a parameter the index would make each slice a module of its own, and synthesis of the large build would then run past 21 GB. The index only fills the slice bits of a line address rebuilt from a tag.

The RTL carries the measures below for timing. None moves a port by a cycle unless it says so.

Tag pipeline
~~~~~~~~~~~~

* The register block exports the next value of ``HOST_ENABLE``, and each tag pipeline keeps a copy (``host_enable_reg``) loaded from it and reset alike. The register block's one flop cannot drive the P3 decisions of eight slices within the cycle. The top checker asserts that the copies equal ``HOST_ENABLE``.
* The tag check reduces the directory match at P2 and registers the hit, the one-hot lowest way and its index beside ``p3_dir_match_reg``. This keeps the reduction's OR trees off the P3 decisions.
* The directory's request case is decoded at P2 and registered one-hot (``p3_op_request_reg``), because at P3 it fans out to the next entry of each way.
* The directory forms the next entry of each way as if that way held the line, and one more for a miss. The lowest match picks among finished entries, and each way of the row takes its own entry, which means the written way is never decoded. Whether the request writes a way comes from that way's write and probe start and from the registered pass, keeping the request decision's branch chain off the row.
* The maintenance decision forms the line action of each way from the entry as read. A removed requester's outcome is formed for each way and registered at P4 beside the row as read (``p4_outcome_state_reg``, ``p4_outcome_pointers_reg``), and P4 writes it over that row. The way such a pass writes settles after the directory's allocation, and a row select behind it cannot close at P3.
* Both directory victim choices search from the rotate count with ``dmsc_rotate_encode``. It encodes the bits from the start upward beside the whole vector, with no rotator or adder around the encoders. A picked way is live unless the invalid class was picked, which keeps the victim index off the eviction's valid. The rotate encode proof checks the search against a rotate, encode and rotate-back search.
* The victim search settles after the branch conditions of P3. The decisions therefore select the directory's way or the victim way last, after their branches (``record_way``, ``cmd_way``). An eviction pass allocates no directory way, and its record compare takes the match index.
* A victim buffer token released at P3 reaches the pool through a register (``u_issue.token_release_reg``), which takes the victim choice off the pool's adder. P0 counts the registered release as a free token, and no issue or reservation waits for it.
* The tag arrays decode the bank of the P3 set and register it one-hot (``cache_write_bank_reg``, ``dir_write_bank_reg``), gated by the pass's write bits. The same registers hold the init walk, formed a cycle early from the walker's next row. Each bank's write, enable and address select then come straight from a flop, ahead of the read decode of the flop arrays.

Trackers
~~~~~~~~

* The next free request tracker is picked one cycle ahead and held one-hot in ``u_issue.pick_reg``, with a found bit that forms ``s_req_ready``. The accept drives only a 2:1 select in front of the register, and an entry allocates on ``s_req_valid`` and its bit of the pick. A tracker freed at the end of a cycle can take a request from the second cycle after. The ready therefore rises one cycle late when all free trackers were freed in the cycle before.
* The continuation candidate is held one-hot (``u_issue.cand_onehot_reg``). Its fields are taken by AND-OR over it and each entry's issue enable reads its own bit, with no index decode before the P0 conflict check. The arbiter moves on in each cycle, also when a CompAck hand-off displaces its pick, which keeps the late CompAck off its pointer.
* Each entry registers its issue (``issued_reg``) and counts it as in the pipeline until ``in_pipe_reg`` takes it. The issue paths end in this one flop per entry, and the rest of the entry reads either flag (``in_pipe_now``).
* A waiter reads its predecessor's recorded way and record bit by the stored index alone, and only the wake depends on the completion (see the slice notes, Chains). An operation that joins a tail completing in the same cycle is woken one cycle later from a registered copy of the completions.
* The victim line compare of a deferred eviction is registered at P4, and the eviction tracker settles at P5 behind its victim line's tail.
* Each entry checks a CompAck, snoop response or host data beat against its own index, requester, targets and expected data, in place of a 128-way select broadcast back to the entries. The OR of the checks serves only the error and the line buffer's write of a host beat.
* A message that no entry takes has its error and tracker index registered, and its line address is selected from that register in the next cycle (see the slice notes, Errors). The protocol error report is therefore one cycle later than the message.
* The maintenance walker allocates a maintenance tracker from registers and a short encode. Its queue head is read from a register that refills in the cycle it empties, so an action reaches the pipeline one cycle later when the queue was empty. Up to two armed actions wait in a register slice, so the arm waits for no ready of the same cycle and the action rate is one per cycle. The arm does not wait for the encode of the way either, because a queue head that is not a retry always has a way left (an entry is queued only with a way or as a retry and leaves when its last way is armed). The walker checker asserts this.
* The router sends a prefetch bit beside the opcode (``m_req_prefetch`` into the slice's ``s_req_prefetch``), formed from the demand head's valid and stored opcode. The tracker's budget drop, acceptance and queues read the bit, and the trackers' prefetch flags load from a decode of the opcode, which leaves the bit few loads. The tracker checker asserts that the bit equals the decode whenever the request is valid.

Data array and send unit
~~~~~~~~~~~~~~~~~~~~~~~~

* The corrected line and its word flags are registered at the end of P6, and their consumers work at P7 (see Read data path).
* The double-bit flags are registered a second time, split by groups of 16 trackers (``result_double_group_reg``, eight groups in the large build), each zero unless the read's tracker is in the group. P7 forms the drop, the rewrite request and the data result once per group, and each entry compares only the low four bits of the tracker index. No flag then drives the flags of all 128 entries.
* The send unit registers its response pick (``rsp_pick_reg``) and reads the entry's fields by it in the next cycle. A pick that finds the response queue empty is offered to the crossbar in that cycle, and the register costs no cycle. The tracker hears of the pick from the same register, and the arbiter masks the last pick by a one-hot copy loaded with the grant (``rsp_pick_onehot_reg``).
* The round-robin arbiter keeps its last winner as an index and finds the lowest request in the masked and the full vectors by a tree of two-way picks. No select drives more than the index width.
* A WriteGrant held for its snoops reads the end of the snoop phase from a register (``snoop_done_reg``), which takes the target count off the arbiter.
* A line buffer read is counted against its host from the registered read header in the cycle it returns, and the admission adds it in that cycle.
* The slice's error reports leave it through a register on each channel (``report_la_reg`` and its neighbours).

Memory request unit
~~~~~~~~~~~~~~~~~~~

* The failed-write table applies its updates one cycle late, which keeps the write table read that supplies the address off the table compare. Lookups see the staged update and answer as if it had been applied at once.
* The write response is also registered one-hot (``b_select_reg``), decoded from the response tag. The pending-write table masks freed tails and clears entries from it, which keeps the index decode off the read lookup's path into the miss queue.
* The read issue forms the candidate release and the queue pop for either lookup result, and the lookup picks between them last.

Host ports and router
~~~~~~~~~~~~~~~~~~~~~

* Each host port registers its fence (``fence_reg``), which comes from the register block across the die, and uses the register everywhere except in the reset of the egress credit counts. A port therefore starts and stops dropping one cycle after its host enable falls or rises (interface specification, Host removal). The host port checker asserts that nothing reaches the host from the second cycle of a fence.
* The egress credit counts clear on the fence as it arrives, one cycle before the senders stop. A credit that a host returns in the first cycle of its enable is then kept, and nothing is sent on a cleared count.
* Responses leave the ingress queue through a two-entry head stage, whose entries hold the response with its opcode and slice check decoded. The queue pops whenever the second entry is free, which is a register, and its pointers, level and flags depend on neither the routing readies nor the fence. A response that finds the queue empty and the stage with room is written into the stage directly. It reaches the slices in the cycle after it arrives, and the slices can take one response per cycle. Credits return when a response leaves the head, and the queue and the stage together never hold more than ``RSP_CREDITS``.
* The router's prefetch register keeps a one-hot copy of its host (``pf_host_onehot_reg``) and reads the host's prefetch permission through it. The request valid then waits for no select over the hosts.
* The stride detector adds only the bits below each candidate step's sign, a step being at most four strides. The carry and the sign pick the base's high part, one above it or one below it, each matched against the access's region from registers, and the region check waits only for the short add. The taken candidates are decoded into one-hot picks, which choose the new fields in one level.

Current figures
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - build
     - worst slack (ps)
     - total negative slack (ps)
     - worst group
   * - one slice (``make synth TOP=dmsc_slice``)
     - +104.8
     - 0
     - ``u_tag_pipe.u_data.p7_tracker_reg`` into the line buffer's read row (23 levels)
   * - whole large build (``make synth``)
     - +18.0
     - 0
     - a slice's ``u_send.rsp_pick_reg`` into a host port's request credit (41 levels), then ``u_maint.start_la_reg`` into ``p4_scan_ways_reg`` at +18.9
   * - whole layout build (``make gate-reset``)
     - +61.8
     - 0
     - a slice's ``u_send.rsp_pick_reg`` into a host port's request credit (35 levels)

The three figures come from commit bde290b, whose RTL is this tree's but for the declared width of one constant in the rotate encode, whose value is the same. The whole layout build has 713,818 cells after synthesis.
