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
  ``dmsc_host_port`` holds ingress queues for requests, responses and data, each returning its own credits, and egress queues for snoops, responses and data, each spending credits that the host returns. The snoop path has its own queue and credits. A snoop that finds its egress queue empty goes from the crossbar straight to the port's output register. The request queue offers each slice the oldest request queued for it (see Request window). Line data reaches the port one cycle after its crossbar handshake (see Read data path). Responses leave their queue through a two-entry head stage, and the port registers its fence (see Timing, Host port fence and response head). A table of snoops outstanding at the host lets the port answer for a removed host. Beside the request window, a stride detector (``dmsc_prefetcher``) watches the host's reads and offers prefetches on a lane of their own (see Stride prefetcher).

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
     - a stage holds about 18 levels of logic (2.5 ns at the slow corner). The tracker address compare spans P1 and P2, and victim choice uses masks computed in P2. The failing path groups and their fixes are in Timing below. The slice hash sits between the request input and the host port's request queue and takes at most six levels of two-input XOR (two slices), or three levels and a 256-entry table for other counts. The host port of the large build alone (``make synth TOP=dmsc_host_port``) meets timing with 624 ps of slack, and no hash path is among its 20 worst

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

The block is timed at the ASAP7 slow corner with a 2778 ps clock (360 MHz), and every port has a fifth of the period taken outside the block. Slack is reported before buffering repair, with ideal clocks and wires estimated by fan-out. ``make synth`` times the large build, and ``make synth TOP=dmsc_slice`` times one slice of it in about an eighth of the processor time and a fifth of the memory (200 s and 2.2 GB against 1555 s and 10.7 GB), so we iterate on the slice. Synthesis writes the path of every failing endpoint and folds them into groups that share a start and an end register, with bit and instance indices folded (``failing_groups.txt`` in the synthesis folder). The tables below list those groups.

Each slice takes its index on the input ``slice_index``, which ``dmsc_top`` ties to the slice's number, rather than as a parameter. Every slice is then the same module, so synthesis of the large build builds the slice once and repeats it. The index only fills the slice bits of a line address rebuilt from a tag, which a constant removes in the whole design. As a parameter it made each of the eight slices a module of its own, and synthesis of the large build then ran past 21 GB and could not finish.

One slice before these changes (``make synth TOP=dmsc_slice``), worst slack -246.8 ps, total negative slack -79.9 ns, 730 failing endpoints:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_mem_req.b_index_reg``
     - ``u_mem_req.u_failed_table.la_reg``
     - 29
     - 672
     - -246.8
   * - ``u_tracker.g_entry[*].u_entry.targets_reg``
     - ``u_tracker.g_entry[*].u_entry.record_way_reg``
     - 43
     - 47
     - -138.4
   * - ``u_mem_req.b_index_reg``
     - ``u_mem_req.u_failed_table.valid_reg``
     - 27
     - 1
     - -113.4
   * - input ``s_snprsp_tracker``
     - output ``error_la``
     - 27
     - 10
     - -35.7

The tracker group is the path that the large build also showed. A tracker's snoop targets feed its completion, the completion of the predecessor is selected by a waiting tracker's stored index to wake it, and the wake selected the source of the recorded way by a second index. The victim-tail match of a deferred eviction (128 line compares, an encode and the completion of the found tail) ended in the same register. The last group runs from port to port of the slice and takes the full input and output delays, which the slice's neighbours do not have in the large build.

The changes:

* The recorded way and record bit are read by the stored predecessor index alone, so only the wake depends on the completion in that cycle.
* An operation that joins a tail completing in the same cycle no longer takes the wake at P2. It waits, and the tracker array wakes it one cycle later from a registered copy of the completions. A completed tracker keeps its record bit until it is allocated again.
* The victim-tail compare is registered at P4 and the deferred eviction tracker settles at P5 (see the slice notes, Chains).
* The failed-write table applies its updates one cycle later, and its lookups see the staged update.
* The removed requester's directory outcome at P3 is formed for every way of the row in parallel and only picked by the entry's way.

One slice after the first four changes (``make synth TOP=dmsc_slice``), worst slack -157.4 ps, total negative slack -17.3 ns:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_check.p4_dir_pointers_reg``
     - 37
     - 156
     - -157.4
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_check.p4_dir_state_reg``
     - 36
     - 16
     - -72.3
   * - ``u_data_array.read_bank_reg``
     - ``u_send.host_lines_reg``
     - 47
     - 14
     - -26.4
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_check.p4_dir_keep_reg``
     - 34
     - 1
     - -3.4

No tracker or failed-table group fails. The P3 groups end in the directory row that the maintenance decision forms after the request decision, where the removed requester's outcome added a pointer remove and an empty test, which the last change took off the way select. With it, ``make synth TOP=dmsc_tag_check`` has no failing endpoint, and its worst path, from the same P3 match into the P4 directory pointers, has 77.4 ps of slack. The send group is in the send path, from the data array's read bank into the per-host line count, and is not changed here.

One slice after all five changes (``make synth TOP=dmsc_slice``), worst slack -146.2 ps, total negative slack -4.3 ns, 56 failing endpoints:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - input ``s_snprsp_tracker``
     - output ``error_la``
     - 32
     - 42
     - -146.2
   * - ``u_data_array.read_bank_reg``
     - ``u_line_buffer.u_high.g_macro.read_row_reg`` and ``u_low``
     - 43
     - 2
     - -93.9
   * - ``u_data_array.read_bank_reg``
     - ``u_send.host_lines_reg``
     - 48
     - 2
     - -12.1
   * - ``u_data_array.read_bank_reg``
     - the line buffer's macros (``u_high`` and ``u_low``)
     - 42
     - 10
     - -6.3

The P3 group no longer fails in this run. The worst group is again the port-to-port path of the slice alone.

The large build after all five changes (``make synth``), 3.73 million cells, worst slack -64.9 ps, total negative slack -2.2 ns, 71 failing endpoints. Slice registers are under ``g_slice[*].u_slice``:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_check.p4_dir_pointers_reg``
     - 34
     - 20
     - -64.9
   * - ``u_data_array.read_bank_reg``
     - ``u_line_buffer.u_high.g_macro.read_row_reg`` and ``u_low``
     - 47
     - 4
     - -59.1
   * - ``u_tracker.g_entry[*].u_entry.targets_reg``
     - ``u_send.u_rsp_queue.g_flop.memory``
     - 43
     - 28
     - -53.5
   * - ``u_data_array.read_bank_reg``
     - ``u_tracker.g_entry[*].u_entry.rewrite_reg``
     - 51
     - 7
     - -24.5
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_check.p4_dir_state_reg``
     - 32
     - 1
     - -23.2
   * - ``u_data_array.read_bank_reg``
     - ``u_tracker.g_entry[*].u_entry.update_reg``
     - 45
     - 7
     - -17.1
   * - ``u_ack_xbar`` output register
     - ``u_regs.u_error_log.slice_first_reg``
     - 32
     - 1
     - -10.6
   * - ``u_snprsp_xbar`` output register
     - ``u_regs.u_error_log.slice_last_reg`` and ``slice_first_reg``
     - 33
     - 3
     - -9.3

No tracker recorded way and no failed-table register fails. The P3 directory group still misses in the large build, although one slice's tag pipeline alone meets it, so the request decision and the maintenance decision at P3 need another register stage or a shorter directory decision. The data array's read bank starts three groups, into the line buffer's read row register and into the rewrite and update requests that P6 sets in the tracker. The tracker's response readiness into the send unit's response queue and the two groups from the message crossbars into the error log complete the list. We have not yet traced the logic inside these paths.

Per-way directory row
~~~~~~~~~~~~~~~~~~~~~

On a later tree, one slice (``make synth TOP=dmsc_slice``) failed worst from ``u_tag_pipe.u_check.p3_dir_match_reg`` into ``u_tag_pipe.u_commit.p4_dir_pointers_reg`` (-187.4 ps, 41 levels, 152 endpoints) and into ``p4_dir_state_reg`` (-164.0 ps, 39 levels, 15 endpoints). The path encoded the match, selected the hit way's pointers, added the requester, ran the request's case, decoded the written way into the row, and then removed a removed requester, tested the entry for empty and picked the maintenance row, all in series. We kept the stages and moved every select to the end:

* The directory forms the next entry of every way as if that way held the line, and one more for a miss, each from the way's own state and pointers. The lowest match picks among finished entries, and each way of the row takes its own entry, so the written way is never decoded.
* Whether the request writes a way comes from that way's own write and probe start and from the registered pass, so the request decision's branch chain stays off the row. A full set never writes, because the directory's row already leaves out a miss without a way.
* The removed requester's outcome is formed per way from the request's entry for that way, and the line actions of maintenance passes per way from the entry as read. The registered pass kind picks the line action, the outcome or the request row.

Every pass still decides on the set registered at P3 and writes it at P4, so the set conflict hold at P0 covers back-to-back passes on one set as before, and the read hit and the ownership handoff keep their cycles. The large build now forms nine next entries per slice (eight ways and a miss). One slice grew from 380,908 to 383,538 cells.

One slice after this change (``make synth TOP=dmsc_slice``), worst slack -175.1 ps, total negative slack -6.2 ns, 46 failing endpoints:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - input ``s_snprsp_tracker``
     - output ``error_la``
     - 28
     - 42
     - -175.1
   * - ``u_data_array.read_bank_reg``
     - ``u_send.u_data_queue.g_flop.memory``
     - 43
     - 4
     - -10.5

No P3 group fails. The worst group is the slice's port-to-port path, which takes the full input and output delays that its neighbours do not have in the large build. The large build has not been synthesized again on this tree.

The data array's read bank register started the worst groups of the large build when the word check and correction and everything that consumed the read shared the cycle after it (40 to 53 levels, into the line buffer's read row, macros and update queue, the send unit's line counts and data queue, the tracker's update, rewrite, refetch and snoop beat flags, and the data error syndrome). The corrected line and its word flags are now registered at the end of P6, and their consumers moved to P7 (see Read data path). The data array alone (``make synth TOP=dmsc_data_array``, large build parameters) meets 360 MHz with 237.7 ps of worst slack, on the path from the read bank register through the bank select and the check into a word's single-bit flag, 27 cells deep.

One slice with the read register (``make synth TOP=dmsc_slice``) has no failing endpoint that starts in the data array or its read register. It reports a worst slack of -620.9 ps, a total negative slack of -114.1 ns and 437 failing endpoints. Most of them start at the tracker array's continuation candidate register and end in the continuation arbiter's mask and the tracker entries' flags (-620.9 ps to -11.1 ps, 24 to 49 levels), a path that, as the RTL reads, runs through the P0 set conflict check into the continuation ready and that this change does not touch. The others are the port-to-port group into ``error_la`` (-343.8 ps), a tracker's fresh flag into its recorded way (-253.2 ps), the tracker's snoop targets into the send unit's line counts and response queue (-224.0 ps and -190.4 ps) and the memory request unit's write response index into the miss queue (-44.0 ps). A run of the same slice on the tree before the change did not finish, so the two have not been compared. The large build has not been synthesized since the change.

Response path
~~~~~~~~~~~~~

One slice before this change (``make synth TOP=dmsc_slice``) failed in two groups that start at a tracker's snoop targets. The first ran through the entry's response readiness, the send unit's 128-way round-robin arbiter and the select of the winner's host, rid and opcode into the response queue (39 levels, 36 endpoints, -87.1 ps). The second ran through the data arbiter and the line buffer grant into the per-host line count (47 levels, 1 endpoint, -17.8 ps).

The changes:

* The send unit registers its response pick and reads the entry's fields by the registered index in the next cycle. The pick is offered to the crossbar in that cycle when the response queue is empty, so a response leaves no later than before.
* The tracker hears of the pick from the same register, and the last pick is masked from the arbiter until then. With the pick told to the tracker in its own cycle, the first synthesis run failed by 254.1 ps from the snoop targets through the arbiter back into the entries' response flags (44 levels, 128 endpoints).
* A WriteGrant held for the snoops reads the end of the snoop phase from a register, one cycle after the last answer, which takes the target count off the arbiter.
* A line buffer read is counted against its host from the registered header in the cycle it returns, and the admission adds it in that cycle, so it admits the same lines as before.

One slice after all four changes (``make synth TOP=dmsc_slice``) has no failing group from the trackers into the send unit or back. It still fails, with a worst slack of -531.6 ps, total negative slack -640.8 ns. Every group but three starts at the data array's read bank register, and ends in the P6 requests of the tracker entries (-531.6 ps, 49 levels), the line buffer's read row and macros, the send unit's data queue, read header, data arbiter and line count, and the line buffer's and memory request unit's skids. The first run of this change, whose RTL differs only in the response pick, the registered snoop end and the waiter's record copy, failed instead from the host data beat input ``s_dat_tracker`` into the same entry flags (-295.7 ps, 32 levels), and had no group from the read bank. The second run took 747 processor seconds against 307 on a heavily loaded machine. The other groups are from ``s_ack_tracker`` into the continuation arbiter's pointer (-321.1 ps, 28 levels, 74 endpoints), from ``s_ack_tracker`` to the output ``error_la`` (-60.5 ps, port to port) and from the memory request unit's write response index into its miss queue (-24.4 ps). The first came from the CompAck hand-off holding the arbiter's pointer when it displaced the pick. The arbiter now moves on in that cycle, which takes the CompAck off the pointer, and this was not timed again.

Error reports
~~~~~~~~~~~~~

The slice's error reports now leave the slice through a register on every channel (see the slice notes, Errors), so the snoop response and CompAck tracker indices that select a protocol error's address end inside the slice. One slice after that change (``make synth TOP=dmsc_slice``), worst slack -11.6 ps, total negative slack -22.8 ps, 2 failing endpoints:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_tracker.g_entry[*].u_entry.targets_reg``
     - ``u_send.host_lines_reg``
     - 56
     - 1
     - -11.6
   * - ``u_tracker.cand_reg``
     - ``u_tracker.cand_reg``
     - 36
     - 1
     - -11.1

The group from input ``s_snprsp_tracker`` to output ``error_la`` is gone, and the P3 directory groups did not fail in this run. The two groups of the large build from the message crossbars into the error log start at the same tracker index selects, so they should now end in the new register, but the large build has not been synthesized with it.

Two later runs of the same target moved the index paths into the new register instead. With the FIFO head select of the next change, input ``s_ack_tracker`` to ``report_la_reg`` failed by 23.7 ps (27 levels, 1 endpoint, and no other group). With the report payload also loaded in every cycle, input ``s_snprsp_tracker`` to ``report_la_reg`` failed by 72.4 ps (28 levels, 8 endpoints), behind the tracker's snoop targets into ``u_send.host_lines_reg`` (-197.5 ps, 47 endpoints) and into the send unit's response queue (-22.2 ps), so the payload load was put back on its valid bit. In the slice alone these paths start a fifth of a period late at the input. In the large build the message crossbars' output registers drive them, with the whole period for the path. Registering the three candidate addresses (CompAck, snoop response and dropped beat) before the choice by error kind would cut the paths further.

Message checks and response pick
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On a later tree one slice (``make synth TOP=dmsc_slice``) failed with a worst slack of -215.8 ps, total negative slack -12.0 ns, in these groups:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``s_snprsp_tracker``
     - ``report_la_reg``
     - 34
     - 42
     - -215.8
   * - ``s_snprsp_tracker``
     - ``u_tracker.g_entry[*].u_entry.rewrite_reg``
     - 35
     - 29
     - -204.6
   * - ``s_snprsp_tracker``
     - ``u_tracker.g_entry[*].u_entry.update_reg``
     - 34
     - 29
     - -149.9
   * - ``s_snprsp_tracker``
     - the entries' poison, snoop data, refetch, snoop beat, merge and line ready flags
     - 28 to 32
     - 57
     - -104.9 to -32.8
   * - ``u_send.rsp_pick_reg``
     - ``u_send.rsp_pick_reg``
     - 45
     - 6
     - -43.6
   * - ``u_tracker.g_entry[*].u_entry.targets_reg``
     - ``u_send.read_header_reg``
     - 48
     - 1
     - -12.3
   * - ``u_send.rsp_pick_reg``
     - ``u_send.u_rsp_arbiter.mask_reg``
     - 33
     - 15
     - -4.9

The tracker array formed one "message is expected" bit by selecting the indexed tracker's snoop targets, data host and requester through a 128-way select, and broadcast it back to every entry's flags and to the choice of the error address. The send unit decoded its registered response pick into a mask in front of the 128-way round-robin arbiter, whose prefix over all requesters ended in one select that drove every grant and mask bit. Earlier runs showed the same shape from ``s_dat_tracker`` and ``s_ack_tracker``.

The changes:

* Every entry checks a CompAck, snoop response or host data beat against its own index, requester, targets and expected data. The OR of the entries' checks is used only for the error and for the line buffer's write of a host beat. A CompAck wakes a successor through its predecessor's own check, selected by the stored predecessor index.
* A message that no entry takes has its error and tracker index registered, and the line address is selected from the registered index in the next cycle (see the slice notes, Errors). Only the protocol error report moves, by one cycle, so the snoop answer, snoop data and CompAck paths keep their cycles and the two-host ownership miss stays at 78 of 80.
* The round-robin arbiter keeps its last winner as an index and finds the lowest request in the masked and the full vectors by a tree of two-way picks, so no select drives more than the index width. It gives the same grants as before, from reset on.
* The send unit masks its last response pick from a one-hot register loaded with the grant, in place of a decode of the registered index.

One slice after these changes (``make synth TOP=dmsc_slice``) has no failing endpoint. The worst slack is 48.9 ps, from the memory request unit's write response index into its miss queue, and the next is 90.0 ps into the send unit's read header. No message input, response pick or arbiter mask is among the 20 worst paths. The slice has 383,513 cells against 396,171 before, and the run took 316 processor seconds. The large build has not been synthesized with these changes.

After the removal fixes and the tags without the implied slice bits were merged, one slice (``make synth TOP=dmsc_slice``) missed again by 43.5 ps, with a total negative slack of -183 ps in 7 endpoints. The memory request unit's write response index into its miss queue failed by 43.5 ps (34 levels, 2 endpoints), a path that passed with 48.9 ps in the run above at the same RTL. The P3 directory state into the P4 directory pointers and state failed by 27.5 ps and 8.7 ps (34 levels, 5 endpoints), through the write that a removed requester's outcome takes (design review, RV-2).

Write response and removed requester's outcome
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two groups above, read from the failing paths:

* The write response index register drove the pending-write table's decode of the freed entry, which masks a tail freed in the same cycle out of the read lookup. Its fan-out to the 64 entries and the decode took 984 ps of the 2792 ps path, before the tail match, the lookup's found bit, the candidate release, the queue pop and the miss queue's level count.
* All five directory endpoints were in way 6. The path ran from the state of way 0 through the directory's victim choice (class, rotate, encode and the add of the rotation) into the allocated way's write, which the removed requester's outcome takes as its way's write bit, and then through the maintenance decision's row select. For a matched way the allocation plays no part in that bit, but synthesis cannot see that.

The changes:

* The write response is also registered one-hot, decoded from the response tag before the register, and the table masks freed tails and clears its entries from it. The index stays for the freed entry's address and the chain and side-list compares.
* The read issue forms the candidate release and the queue pop for either lookup result, and the lookup picks between them last.
* The maintenance decision no longer writes a removed requester's outcome into the P3 row. The outcome state and pointers of every way and the ways it writes are registered at P4 beside the row as read, and P4 writes them over it on the way to the array. The write enable of the pass is unchanged, and the pass still decides on the set registered at P3 and writes at P4, so no cycle is added on the hit, miss, fill, CompAck or snoop path.

One slice after these changes (``make synth TOP=dmsc_slice``), 384,832 cells against 381,893, worst slack -44.5 ps, total negative slack -161.9 ps, 5 failing endpoints:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - input ``s_ack_host``
     - ``u_tracker.cand_reg``
     - 24
     - 4
     - -44.5
   * - input ``s_ack_host``
     - ``u_tracker.cand_valid_reg``
     - 24
     - 1
     - -13.5

Neither changed group fails, and none of their paths is among the 20 worst, the last of which has 25.3 ps of slack. The new groups start at the CompAck host input, a fifth of a period late, and run through the tracker into its continuation candidate, whose RTL these changes leave as it was. The run before them had no such path among its 20 worst (down to 61.6 ps), so this group moves with the synthesis of the rest of the slice, as the memory request unit's did. In the large build the CompAck crossbar's output register drives the input with the whole period.

The units alone give the same picture. The memory request unit (``make synth TOP=dmsc_mem_req``) has no failing endpoint and 282.4 ps of worst slack, from the read candidate's address through the lookup into the miss queue's prefetch buffer. The tag pipeline (``make synth TOP=dmsc_tag_pipe``) has no directory row path among its 20 worst, but fails by 25.1 ps in one endpoint, from the P3 replacement values through the cache victim choice and the victim token release into ``u_issue.victim_tokens_reg`` (35 levels). The same target on the tree before these changes had no failing endpoint and 116.7 ps of worst slack. That path's RTL is not changed either, and it does not fail in the slice.

Whole large build
~~~~~~~~~~~~~~~~~

The large build has eight slices. Each takes its index on a port, so the slices are one module, and synthesis builds it once. Built flat, the whole design still grew past 15.7 GB with four threads and past 20 GB with two, and both runs were stopped. ``make synth`` therefore keeps the slice as a block and builds it apart, which takes 1,560 processor seconds and 10.2 GB. Logic is not optimized across a slice's ports, and paths that cross them are timed against an estimate of the border.

The whole large build on the final tree (``make synth``), 3,910,786 cells, worst slack -98.3 ps, total negative slack -603.0 ps:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_regs.host_enable_reg``
     - ``g_host[*].u_host_port.u_rsp_queue.g_flop.valid_reg``
     - 33
     - 3
     - -98.3
   * - ``u_regs.host_enable_reg``
     - ``g_host[*].u_host_port.u_rsp_queue.full_reg``
     - 32
     - 4
     - -86.5
   * - ``u_rsp_queue.g_flop.read_pointer_reg``
     - ``u_rsp_queue.full_reg``
     - 35
     - 1
     - -68.5
   * - ``u_rsp_queue.g_flop.read_pointer_reg``
     - ``u_rsp_queue.g_flop.valid_reg``
     - 36
     - 1
     - -66.6
   * - ``u_regs.host_enable_reg``
     - ``u_rsp_queue.level_reg``
     - 31
     - 4
     - -33.1
   * - ``u_rsp_queue.g_flop.read_pointer_reg``
     - ``u_rsp_queue.level_reg``
     - 35
     - 1
     - -30.9
   * - ``u_regs.host_enable_reg``
     - ``u_rsp_credit.pending_reg``
     - 31
     - 4
     - -18.6

Every failing path ends in a host port's response queue or its response credit, and none starts or ends in a slice. The host enable bits leave the register block and reach the queue's push and pop within the same cycle, and the queue's read pointer runs through its head select into its own full and valid flags. The host port alone of the large build met timing on an older tree, with the enable on an input port a fifth of a period late. The port now registers its fence and decodes the response head in a stage of its own (see Host port fence and response head below).

Layout build tag arrays
~~~~~~~~~~~~~~~~~~~~~~~

The whole layout build (``make gate-reset``) is synthesized with the same script and corner as ``make synth``. On the tree before this change it failed only in each slice's tag pipeline, from the P4 write set and valid into the read registers of the flop-based RRPV arrays (14 levels). Every bank's tag, RRPV and directory RAM takes the P4 write row when the write set's bank is its own and the read row otherwise, and that compare fed two single-strength gates that each drove 22 address select loads with a 1.4 ns slew, ahead of the array's read decode.

The tag arrays now decode the bank of the P3 set and register it one-hot, gated by the pass being live and by its cache and directory write bits, so each bank's address select is a flop output. The register holds exactly what the P4 compare gave, and a bound assertion checks it against the P4 write in every cycle. No pass gains a cycle and the RAM wrappers are unchanged.

.. list-table::
   :header-rows: 1

   * - tree
     - worst slack (ps)
     - total negative slack (ps)
     - failing endpoints
     - failing groups
   * - before the change
     - -233.0
     - -7,153.2
     - 68
     - 2, P4 set and valid into the RRPV read registers
   * - with the change
     - -103.6
     - -125.2
     - 2
     - 1, P3 directory state into the P4 eviction address

No path into an RRPV, tag or directory array fails with the change. The remaining group runs through the P3 decision into ``p4_evict_la_reg`` (31 levels), fails by 103.6 ps in one slice and 21.6 ps in the other, and did not fail in the run before the change, whose RTL differs only in the tag arrays and their wiring. Both runs took about 350 to 390 processor seconds and 3 GB.

One slice of the large build (``make synth TOP=dmsc_slice``) had no failing endpoint with the change, with a worst slack of 76.9 ps from the P3 directory match into the P4 directory pointers and 382,244 cells. The same target on the tree before the change gave -43.5 ps, a total negative slack of -183.1 ps in 7 endpoints, from the memory request unit's write response index into its miss queue and from the P3 directory state into the P4 directory pointers and state.

Final tree
~~~~~~~~~~

With every change above merged, one slice of the large build (``make synth TOP=dmsc_slice``) has no failing endpoint, with a worst slack of 22.3 ps, 381,972 cells, 318 processor seconds and 2.5 GB. The whole layout build (the synthesis of ``make gate-reset``, 652,469 cells) has no failing endpoint either, with a worst slack of 23.9 ps. The whole large build fails by 98.3 ps in the host ports' response queues, as listed under Whole large build.

Host port fence and response head
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both failing groups of the whole large build ran through a host port's response queue. The host enable left the register block, became the port's fence and went through the removed answer logic into the port's snoop response valid. The queue's head was selected by the read pointer, and its opcode decode and the snoop table compare decided the same valid and the CompAck valid. The valids went through the crossbars' arbitration, came back as their readies, and decided the pop into the queue's level and flags and the response credit, all in one cycle.

We took the fence and the ready off the queue:

* Each port registers its fence (``fence_reg``), and everything in the port uses the register except the reset of the egress credit counts. A port therefore starts and stops dropping one cycle later than before. The interface specification gives the cycles under Host removal, and the host port checker asserts that nothing reaches the host from the second cycle of a fence.
* The egress credit counts clear on the fence as it arrives, one cycle before the senders stop. A credit that a host returns in the first cycle of its enable is then kept, and no message is sent on a cleared count.
* Responses leave the queue through a two-entry head stage. Each entry holds the response with its opcode and its slice check decoded on entry. The queue pops whenever the second entry is free, which is a register, so its pointers, level and flags no longer depend on the readies or the fence. The readies now end in the head entry's enables, the stage's two valid flags and the response credit. The second entry takes every arrival behind a valid head, also one that moves on to the head in the same cycle, so its enables do not depend on the readies.
* A response that arrives while the queue is empty and the stage has room is written into the stage directly. It reaches the slices in the cycle after it arrives, as it did from the queue, so CompAcks and snoop responses gain no cycle. The second entry covers the cycle in which the head is taken, so the slices can take one response per cycle. Credits still return when a response leaves the head, and the queue and the stage together never hold more than ``RSP_CREDITS``.

The host unit test now checks that a response reaches the slices in the cycle after the host sends it, and that the slices take one response per cycle for at least 100 cycles in a row with six credits (1,008 in ``make test-one TEST=host`` on fd7051e). On the small build ``hit_latency`` gave 12 cycles and ``ownership_contention`` 78 cycles for the two-host miss, as before (``make test-one TEST=small/hit_latency`` and ``small/ownership_contention``).

The host port alone at the large build's parameters (``make synth TOP=dmsc_host_port``):

.. list-table::
   :header-rows: 1

   * - tree
     - cells
     - registers
     - worst slack (ps)
     - worst path
   * - before the change (3e1df18)
     - 25,431
     - 6,143
     - 533.3
     - input ``fence`` into ``u_req_credit.pending_reg``
   * - with the change (fd7051e)
     - 25,042
     - 6,178
     - 688.0
     - input ``s_comp_valid`` into ``u_req_credit.pending_reg``

The port alone never failed, because its fence and readies are inputs a fifth of a period late, and no response path was among its 20 worst paths in either run. The new worst path runs from the slices' responses through the error answer of an illegal request into the request credit return, which the change does not touch. The laid out port (``make pnr-dmsc_host_port``, layout build parameters) with the change has 32,119 placed cells, a setup slack of 1,326.9 ps at the slow corner and 1,462.4 ps at the fast one, a hold slack of 26.9 and 16.8 ps, no router DRC violation, and a routed netlist proved equal to the RTL. The flow took 39 s. The release tree gave 32,719 cells, 1,260.6 and 1,422.3 ps of setup slack and 30.8 and 16.1 ps of hold slack (README, Layout).

With the change, the whole layout build (``make gate-reset``) has 653,189 cells against 652,469 on 3e1df18 and no failing endpoint, with a worst slack of 25.8 ps against 23.9 ps, both in a slice's P3 directory state into the P4 eviction address. No host port path is among its 20 worst paths in either run, and its netlist still leaves reset with every control output known.

We have not synthesized the whole large build with this change. The group from the host enable should be gone, because the fence now ends in the port's own register and the queue's registers take nothing from the readies. The group from the read pointer is replaced by one from the head entry through the snoop table compare, the crossbars and their readies into the head entry's enables, the stage's valid flags and the response credit. It no longer holds the head select or the level arithmetic, but the head entry's enable has a fan-out of about 17 flops, so its margin in the large build is still to be measured.

Request allocation and continuation candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On 2916f6d, where the whole large build had no failing endpoint, one slice of the large build (``make synth TOP=dmsc_slice``) failed by 30.6 ps, with a total negative slack of -135.5 ps in 6 endpoints and 380,873 cells. Its one group ran from a request tracker's ``valid_reg`` through the free tracker's priority encode, ``s_req_ready`` and the accept into every entry's compare of the request index with its own, and ended in the entry's ``targets_reg`` (23 levels, fan-outs of 76 to 98).

The changes:

* The next free request tracker is picked one cycle ahead and held one-hot in ``u_issue.pick_reg``, with its index and a found bit. The pick is the lowest free tracker of the registered valid vector, and on an accept the same vector less the tracker being taken, so the accept only drives a 2:1 select in front of the register. ``s_req_ready`` is the found bit with ``init_done`` and the new-request queue's ready, and an entry allocates on ``s_req_valid`` and its own bit of the pick. The tracker checker asserts that the allocation is one-hot and lands on a free request tracker, and the tracker proof checks that a request is taken exactly when a tracker was free in the cycle before and was not the one taken then.
* The continuation candidate is also held one-hot (``u_issue.cand_onehot_reg``), loaded from the hand-off vector or the arbiter's grant. Its fields are taken by AND-OR over that register, and each entry's issue enable reads its own bit of it, so no index decode stands between the candidate register and the P0 conflict check.

The first change moves one cycle of acceptance. A tracker whose valid falls at the end of a cycle can take a request from the second cycle after, not the first, and the request takes the lowest tracker that was free in the cycle before, so the tracker index seen at the ports can differ from the old choice. The ready differs from before only when every free tracker was freed in the cycle before, and it then rises one cycle later. The candidate change keeps every port cycle for cycle.

One slice with the allocation change alone (``make synth TOP=dmsc_slice`` on 9132941) has no failing path through ``s_req_ready`` or an allocate enable, and none is among its 20 worst paths. It failed instead by 155.6 ps, with a total negative slack of -6,903.7 ps in 94 endpoints and 384,252 cells, in one start point. Every failing endpoint ran from the continuation candidate ``u_issue.cand_reg`` through the decode of the index, the select of the candidate's line and fields, the P0 conflict check and the continuation ready into the issue enable of every entry, and ended in the entries' pass flags (26 to 33 levels). That path had not been among the 20 worst paths on 2916f6d, whose RTL on it is the same.

One slice with both changes (``make synth TOP=dmsc_slice`` on 4a5abc5) has no failing endpoint in the trackers, and no tracker path is among its 20 worst. It fails by 202.9 ps, with a total negative slack of -24,007.2 ps in 373 endpoints and 400,770 cells, against 384,252 before the candidate change. Every failing endpoint starts at ``u_tag_pipe.u_check.p3_dir_match_reg``:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_commit.p4_record_way_reg``
     - 32
     - 3
     - -202.9
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_commit.p4_targets_reg``
     - 25
     - 16
     - -139.8
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_commit.p4_cache_tag_reg``
     - 25
     - 312
     - -134.9
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_commit.p4_outcome_pointers_reg``
     - 28
     - 32
     - -133.8
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_commit.p4_record_valid_reg``, ``p4_outcome_state_reg``
     - 26 to 29
     - 2
     - -37.0
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_arrays.dir_write_bank_reg``
     - 26
     - 8
     - -26.4

None of these groups failed on 9132941, and the tag pipeline's RTL is the same in both runs, so this is the margin of the P3 directory decision moving with an unrelated change rather than a path that the candidate change made longer. The worst path leaves the match register with a fan-out of 42 and spends its first nine levels, about 1.5 ns, in OR and inverter trees of fan-outs 19 to 86, which as the RTL reads are the directory's hit and lowest-match terms of the way match, before the request and maintenance decisions. A registered hit and lowest match formed at P2 from the array's match takes those levels off P3 without adding a cycle (next section). Both runs took about 130 to 145 processor seconds and 2.3 GB.

On the small build ``hit_latency`` gives 12 cycles and ``ownership_contention`` 78 cycles for the two-host miss with both changes (``make test-one TEST=small/hit_latency`` and ``small/ownership_contention``).

P3 directory match reduction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On fbd5cfd, one slice of the large build (``make synth TOP=dmsc_slice``) failed by 181.2 ps, with a total negative slack of -3,024.7 ps and 388,554 cells. Every failing group started at ``u_tag_pipe.u_check.p3_dir_match_reg``:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - worst slack (ps)
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_commit.p4_record_way_reg``
     - 31
     - -181.2
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_commit.p4_outcome_pointers_reg``
     - 24
     - -122.9
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_commit.p4_outcome_state_reg``
     - 25
     - -114.8
   * - ``u_tag_pipe.u_check.p3_dir_match_reg``
     - ``u_tag_pipe.u_arrays.dir_write_bank_reg``
     - 25
     - -13.0

The first nine levels of each path were the OR and inverter trees that reduced the match to the directory's hit, its one-hot lowest way and that way's index, with fan-outs of 19 to 86. The directory, its overflow probe and the maintenance decision each formed these terms again at P3.

The tag check now reduces the array's match at P2 and registers the hit, the lowest way and its index beside ``p3_dir_match_reg``. The directory, the probe and the maintenance decision take them from those registers. No pass gains a cycle, and every port of the tag pipeline keeps its values cycle for cycle. The directory checker asserts in every pass that the three registers agree with the match.

One slice after this change (``make synth TOP=dmsc_slice`` on 3c71db8), 389,522 cells, worst slack -109.8 ps, total negative slack -542.2 ps:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_data_array.result_double_reg``
     - ``u_tracker.g_entry[*].u_entry.update_reg``
     - 29
     - 6
     - -109.8
   * - ``u_data_array.result_double_reg``
     - ``u_tracker.g_entry[*].u_entry.refetch_reg``
     - 28
     - 1
     - -52.2
   * - ``u_data_array.result_double_reg``
     - ``u_tracker.g_entry[*].u_entry.rewrite_reg``
     - 28
     - 4
     - -37.0
   * - ``u_tag_pipe.u_check.p3_rrpv_reg``
     - ``u_tag_pipe.u_issue.victim_tokens_reg``
     - 34
     - 1
     - -33.6
   * - ``u_data_array.result_double_reg``
     - ``u_tracker.g_entry[*].u_entry.merge_reg``
     - 27
     - 2
     - -29.6
   * - ``u_data_array.result_double_reg``
     - ``u_tracker.g_entry[*].u_entry.snoop_data_reg``
     - 27
     - 1
     - -6.9

No group starts at the directory match. The worst group now runs from the data array's ``result_double_reg``, whose first bit drives 131 loads, into the tracker entries' update, refetch, rewrite, merge and snoop data flags. We have not changed that path or synthesized the large build with this change.

On the small build ``hit_latency`` gives 12 cycles and ``ownership_contention`` 78 cycles for the two-host miss with this change (``make test-one TEST=small/hit_latency`` and ``small/ownership_contention``).

On 23a7ab4, which adds classes, way masks and the bandwidth regulator to these changes, one slice (``make synth TOP=dmsc_slice``) gives the same groups and figures, and the whole large build (``make synth``, the slice kept as a block) has no failing endpoint, with a worst slack of +156.1 ps, 3,912,974 cells and 580,513 registers (11.0 GB at its peak). A per-entry decode of the double-bit result, registered beside ``result_double_reg`` in the data array, would take the 131-load fan-out off the worst group (next section).

Double-bit flags and victim tokens
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On f4b92bf, one slice of the large build (``make synth TOP=dmsc_slice``) still failed in the two groups above, with a worst slack of -109.8 ps, a total negative slack of -542.2 ps in 15 endpoints and 389,522 cells. The worst path spent its first 750 ps in ``result_double_reg`` and its inverter, with 131 and 132 loads. It then reduced the flags to the P7 drop, which went to every tracker entry and, through the line buffer's write port, to the host data arbitration and every entry's beat flags. The token path ran the P3 victim choice into the victim's dirty state, the pass's use of a victim buffer entry and the token release, and then through the pool's adder.

The changes:

* The data array registers the double-bit flags a second time at the end of P6, split by groups of 16 trackers (``result_double_group_reg``, eight groups in the large build). A group's flags are zero unless the read's tracker is in the group. P7 forms the drop, the rewrite request and the data result once for each group, and each entry takes its group's results and compares only the low four bits of the tracker index. The pipeline's own results (the line buffer write, the bypass, the bank write and the error store) are the OR over the groups. ``result_double_reg`` keeps the poison, the error log and the error store's data.
* The token release is registered at P4 (``u_issue.token_release_reg``) and reaches the pool a cycle later. P0 counts the registered release as a free token, both for the issue and for the reservation from the memory request unit.

No event moves by a cycle. The group results are the same signals as before in the same cycle, and the pool with its registered release holds what the pool held when it took the release at P3. The tag data checker asserts that the drop taken from the group copy matches the result's own flags and that each group's results are the pipeline's results for a tracker of that group. The issue checker keeps a count that takes the release at P3 and asserts that it equals the pool plus the registered release. The slice unit tests (``make test-one TEST=slice``, ``slice/directed`` and ``slice/wide``) print the same log line for line as before the change, including the 9-cycle read hit and the worst ReadOwn latency. On the small build ``hit_latency`` gives 12 cycles and ``ownership_contention`` 78 cycles for the two-host miss, as before (``make test-one TEST=small/hit_latency`` and ``small/ownership_contention``). These two and ``random_mix``, ``read_error_poison``, ``dirty_double_bit_read``, ``dirty_single_bit_read``, ``rewrite_second_upset``, ``rewrite_clean_double``, ``errors_same_cycle``, ``flush_corrected_word`` and ``dr6_bresp_poison`` pass on the small build with the checkers on and print the same logs as before the change.

One slice after the change (``make synth TOP=dmsc_slice`` with the RTL of 21b5486) has no failing endpoint, with a worst slack of +145.5 ps, 390,651 cells and 49,125 registers, against 49,054 before. Synthesis now also folds the 2,000 worst endpoints into groups whatever their slack (``worst_groups.txt``). The ten worst groups:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_send.u_data_arbiter.last_reg``
     - ``u_send.read_header_reg``
     - 33
     - 13
     - 145.5
   * - ``u_walker.u_queue.g_flop.read_pointer_reg``
     - ``u_tracker.g_entry[*].u_entry.record_valid_reg``
     - 31
     - 2
     - 148.6
   * - ``u_send.u_data_arbiter.last_reg``
     - the line buffer's ``u_high`` macros
     - 25
     - 5
     - 175.0
   * - ``u_send.u_data_arbiter.last_reg``
     - the line buffer's ``u_low`` macros
     - 25
     - 5
     - 175.0
   * - ``u_walker.u_queue.g_flop.read_pointer_reg``
     - ``u_tracker.g_entry[*].u_entry.wait_reserve_reg``
     - 30
     - 2
     - 181.2
   * - ``u_walker.u_queue.g_flop.read_pointer_reg``
     - ``u_tracker.g_entry[*].u_entry.read_reg``
     - 31
     - 2
     - 190.9
   * - ``u_walker.u_queue.g_flop.read_pointer_reg``
     - ``u_tracker.g_entry[*].u_entry.targets_reg``
     - 30
     - 15
     - 230.5
   * - ``u_walker.u_queue.g_flop.read_pointer_reg``
     - ``u_tracker.g_entry[*].u_entry.grant_reg``
     - 30
     - 2
     - 230.7
   * - ``u_send.u_data_arbiter.last_reg``
     - ``u_tracker.g_entry[*].u_entry.data_leaving_reg``
     - 31
     - 9
     - 235.2
   * - ``u_walker.u_queue.g_flop.read_pointer_reg``
     - ``u_tracker.g_entry[*].u_entry.rsp_op_reg``
     - 30
     - 2
     - 240.7

None of the 2,000 worst endpoints, whose slack reaches 313.5 ps, has its worst path start in the data array's result registers or in the tag check's P3 RRPV, and neither the token pool nor the registered release is among them. The two groups that now lead, from the send unit's data arbiter and from the maintenance walker's result queue into the tracker entries, are not changed here. The large build has not been synthesized with this change.

Continuation acceptance and the init walk select
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On dc00c07 the whole large build (``make synth``) failed by 82.7 ps, with a total negative slack of -19,531.9 ps and 3,929,109 cells. Every failing path started at the continuation candidate ``u_issue.cand_onehot_reg`` and ran through the candidate's fields, the P0 conflict check and the continuation ready into the issue input of every tracker entry (24 to 29 levels). The RTL sets only ``in_pipe_reg`` from that input, but the paths ended in most of the entry's flags (feed, merge, read, fill and others). One slice synthesized alone met the clock on the same tree, and its own paths from the maintenance walker's queue through the maintenance issue into the same flags were its second worst group.

The whole layout build (the synthesis of ``make gate-reset`` on dc00c07, 662,206 cells) failed by 79.2 ps, from the tag arrays' ``walk_done_reg`` into the read registers of the flop-based RRPV arrays (14 levels). The done flag selected the walk row ahead of the write and read rows in every bank's address, and it also zeroes the write data of every bank, so its net had thousands of loads.

The changes:

* Each tracker entry registers its issue (``issued_reg``) and counts the registered copy as in the pipeline until ``in_pipe_reg`` takes it in the next cycle. The continuation ready, the new-request issue and the maintenance issue now end in one flop per entry. The entry's readies, completion, feed and response admission and its ``in_pipe`` output read either of the two (``in_pipe_now``), which equals the old flag in every cycle, because a tracker is never allocated, completed, ordered or finished at P6 in its own issue cycle. The entry checker keeps the old flag as a model and asserts that ``in_pipe`` matches it in every cycle.
* The tag arrays' registered write bank select (``cache_write_bank_reg`` and ``dir_write_bank_reg``) now also holds the init walk, formed a cycle early from the walker's next row. The RAMs take their write and enable from it, and the address takes the write side row only when it is set. The done flag now picks only between the walk row and the P4 row on the write side, and it still zeroes the write data. The tag arrays checker asserts the select against the P4 write and the walk.

No port moves by a cycle. While the walk is past the last row of the smaller array, that array's address now shows the read row instead of the walk row. Its enable is low then, as it was before, so nothing is read or written.

.. list-table::
   :header-rows: 1

   * - run
     - commit
     - cells
     - worst slack (ps)
     - total negative slack (ps)
   * - ``make synth``
     - dc00c07
     - 3,929,109
     - -82.7
     - -19,531.9
   * - ``make synth``
     - 6f6648e
     - 3,938,260
     - +9.2
     - 0
   * - ``make synth TOP=dmsc_slice``
     - 2335b74
     - 390,651
     - +145.5
     - 0
   * - ``make synth TOP=dmsc_slice``, entry change alone
     - c8f3d5c
     - 390,322
     - +179.0
     - 0
   * - ``make synth TOP=dmsc_slice``
     - 6f6648e
     - 390,848
     - +110.9
     - 0
   * - ``make gate-reset`` (synthesis)
     - dc00c07
     - 662,206
     - -79.2
     - not recorded
   * - ``make gate-reset`` (synthesis)
     - 6f6648e
     - 665,935
     - +115.5
     - 0

The large build took 674 processor seconds and 9.6 GB, and the layout build 159 processor seconds and 2.9 GB. In the large build none of the 2,000 worst endpoints, whose slack reaches 121.0 ps, starts at the continuation candidate. Its worst groups on 6f6648e lie outside the trackers:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - levels
     - endpoints
     - worst slack (ps)
   * - ``u_mem_req.u_fill_skid.main_valid_reg``
     - ``u_send.read_header_reg``
     - 32
     - 112
     - 9.2
   * - ``u_send.rsp_pick_reg``
     - ``g_host[*].u_host_port.u_req_credit.pending_reg``
     - 38
     - 4
     - 15.5
   * - ``u_send.rsp_pick_reg``
     - ``g_host[*].u_host_port.req_unreturned_reg``
     - 39
     - 4
     - 16.6
   * - ``u_tag_pipe.u_check.p3_dir_state_reg``
     - ``u_tag_pipe.u_commit.p4_cache_tag_reg``
     - 29
     - 1,596
     - 21.1
   * - ``u_mem_req.u_fill_skid.main_valid_reg``
     - ``u_tracker.g_entry[*].u_entry.read_reg``
     - 28
     - 112
     - 74.9

The large build therefore meets 360 MHz with 9.2 ps to spare, far below the 100 ps we aim for, since the slice's figure moves by up to 200 ps between unrelated changes. In the layout build the worst group now starts at ``cache_write_bank_reg`` and ends in the RRPV read registers (11 levels), and the whole layout build netlist leaves reset with every control output known (``make gate-reset``).

Prefetch request input
~~~~~~~~~~~~~~~~~~~~~~

With the slice's prefetch kind merged, the whole large build (``make synth``) failed by 411.7 ps, with a total negative slack of -1,960,947.6 ps. Every failing group started at the router's demand head valid, ``u_request_router.g_slice[*].head_valid_reg``, and ended in the tracker entries' flags (20 to 26 levels). The head valid steers the 2:1 select between the demand head and the prefetch register, and each opcode bit out of that select loads the opcode register of every tracker entry (109 loads). The tracker decoded opcode 6 from those bits for its prefetch budget, so the allocation enable of every entry waited on three high fan-out nets in series before its own fan-out.

The router now sends a prefetch bit beside the opcode (``m_req_prefetch`` into the slice's ``s_req_prefetch``). It is formed from the head valid and the head's stored opcode, so it equals the decode whenever the request is valid. The tracker's budget drop, acceptance, prefetch flags, new-request queue and prefetch slot read the bit, and the entries still store the opcode. No port of the block and no cycle changes. The slice unit tests drive the bit from their opcode, and the router's unit test checks it against the opcode in every valid cycle.

.. list-table::
   :header-rows: 1

   * - run
     - commit
     - cells
     - worst slack (ps)
     - total negative slack (ps)
   * - ``make synth``, before the change
     - not recorded
     - 4,112,839
     - -411.7
     - -1,960,947.6
   * - ``make synth``
     - 0f08505
     - 4,117,358
     - +9.4
     - 0

The run on 0f08505 took 621 processor seconds and 10.2 GB. None of its 24 worst groups, whose slack reaches 236.9 ps, starts in the router. The worst three are the maintenance unit's range registers into the P4 scan ways (+9.4 ps and +14.8 ps, 25 and 26 levels) and the P4 taken flags into the line buffer's read row (+18.8 ps, 30 levels), neither of which the change touches. The host port's stride detector follows, from ``update_la_reg`` into its entry and update registers (+59.0 ps, 41 levels). The synthesis estimate of the layout misses the clock by 57 ps on a path from the write data crossbar into the slice's host data input, so the margin is not yet the 100 ps we aim for.

Host enable copies and the stride detector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On ce007e4 the whole large build (``make synth``) failed by 315.9 ps, with a total negative slack of -753.6 ns. Nearly every failing group started at ``u_regs.host_enable_reg`` and ended in the request tracker entries (``targets_reg`` at -315.9 ps, 31 levels). The paths ran through the router's prefetch register, whose drop selects the host's permission with the stored host index, into the slice's request valid. The logic was short. The enable bit itself was late, because the timing of a kept block counts the loads behind its ports, and each slice's ``host_enable`` input fed about 11 gates of the P3 decision. One inverter after the register drove 97 loads and took 450 to 600 ps. The stride detector's update stage into its stream entries also failed (-35.2 ps, 26 levels).

The changes:

* The register block exports the next value of HOST_ENABLE (``host_enable_next``), which is the write and the fence as they load the register. Each tag pipeline keeps its own copy (``host_enable_reg``), reset to ones and loaded from that value in every cycle, so the copy equals HOST_ENABLE in every cycle and no cycle of Host removal or the fence moves. The slice takes ``host_enable_next`` in place of ``host_enable``. A checker bound to the top asserts that every slice's copy equals the register after reset. The copy must sit inside the slice, which synthesis keeps as a block. A copy in the router or the host port would be joined with the register block's flop, because synthesis joins registers that are equal from reset on.
* The next group ran from the router's demand head valid into the same entries (-180.3 ps). The slice's prefetch bit loaded the prefetch flag of each of its 107 request trackers, so the router's gate that forms it drove 112 loads. The flags now take a decode of the opcode, which equals the bit whenever a request is valid, and the tracker checker asserts that equality. The bit itself reaches only the acceptance, the budget and the two queues.
* The router reads the host's permission through a one-hot copy of the prefetch register's host, loaded with the arbiter's grant, in place of a 16-way select by the host index.
* A candidate step of the stride detector is at most four strides, 9 bits with its sign. Each candidate adds only the 8 bits below the sign to the base. The high part of the sum is the base's high part, one above it or one below it, chosen by the carry and the sign, and all three are compared with the access's region from registers. The new ahead count, far flag and last asked line are chosen by the number of candidates taken in one AND-OR level, in place of a chain of priority selects. A proof by induction with Yosys's equivalence passes, run by hand on the large build's parameters, found the new stage equal to the old one on all 2,471 points, registers and outputs, from every state.
* The maintenance walker arms an action without its way encode. A head that is not a retry always has a way left, because an entry is queued only with a way or as a retry and leaves when its last way is armed. The walker checker asserts this.

No cycle of the block changes. The unit tests of the register block, the maintenance unit, the host side and the prefetcher, the eight slice unit tests (slice/prefetch fails as listed in the known issues) and the small build's random_mix, host_removal, random_removal, removal_reenable_credits, maint_reset, flush_range, invalidate_range, scrub, random_maint, random_prefetch, prefetch_random, prefetch_enable_change, prefetch_removal_saturated and prefetch_stream give the same logs as on ce007e4. prefetch_stream keeps its known figures, and large/prefetch_stream gave 91.8% and 1.73 times on 2ef40b1, as before.

Each row adds one change to the one above it:

.. list-table::
   :header-rows: 1

   * - tree
     - cells
     - worst slack (ps)
     - total negative slack (ps)
     - worst group
   * - ce007e4
     - 4,160,700
     - -315.9
     - -753,645.2
     - ``u_regs.host_enable_reg`` into ``targets_reg``
   * - host enable copies
     - 4,151,216
     - -180.3
     - -25,739.1
     - router head valid into ``targets_reg``
   * - stride detector
     - 4,162,628
     - +61.2
     - 0
     - walker queue read pointer into ``targets_reg``
   * - prefetch flags from the opcode
     - 4,151,729
     - +34.2
     - 0
     - host port ``rsp_head_reg`` into itself
   * - router one-hot host (2ef40b1)
     - 4,152,103
     - -136.5
     - -13,282.1
     - walker queue read pointer into ``targets_reg``
   * - walker arm (b8724c5)
     - 4,167,655
     - -40.5
     - -9,835.2
     - walker queue read pointer into ``targets_reg``, and ``u_maint.start_la_reg`` into ``p4_scan_ways_reg``

The runs took 640 to 750 processor seconds and 9.9 to 11.6 GB, against 763 s and 12.9 GB on ce007e4. On b8724c5 no path from ``host_enable_reg``, the router or the stride detector is among the 2,000 worst endpoints, whose slack reaches 278.5 ps.

The last two groups are left. The walker's group moved from above +237.6 ps to -136.5 ps between two runs with the same slice, and the group into the P4 scan ways from +64.7 ps to -40.5 ps with the walker change, which does not touch it, so both move by 100 to 370 ps with changes elsewhere in the design. Arming without the encode took the walker's allocation about 30 ps earlier at the tracker. The rest of that path is the walker queue's head select and the tracker entries' allocation, which fans out to every flag of the entry (1,360 ps from the allocation to ``targets_reg``).
