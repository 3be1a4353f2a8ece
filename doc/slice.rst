Slice coherence core
====================

A slice is the home of the lines that hash to it. Its trackers hold every request from acceptance to completion and order requests to one line in a chain. Its tag pipeline reads and writes the cache tags, the RRPVs and the directory in one pass per operation, and it drives the data array, the snoop engine and the memory request unit. The line buffer gives every tracker a line of storage that is reserved with the tracker, so snoop data and write data always have a place to land.

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``dmsc_slice``
     - integration of the units below with the data array, snoop engine and memory request unit
   * - ``dmsc_tracker``
     - the tracker entries with their wake and chain links, the completion and CompAck hand-offs, message checks and the protocol error
   * - ``dmsc_tracker_entry``
     - state of one tracker: request, chain links, pass requests, snoop targets, data and response waits, and the held way of an eviction tracker
   * - ``dmsc_tracker_issue``
     - request tracker allocation, the new-request queue, the continuation arbiter and candidate, the prefetch count and the P0 prefetch slot
   * - ``dmsc_tracker_compare``
     - the address compare of P1 and P2 and the victim line compare of P4 and P5
   * - ``dmsc_tag_pipe``
     - the tag pipeline, P0 to P7, connecting the three stage units below to the tag arrays
   * - ``dmsc_tag_issue``
     - P0: set and bank conflict check, resource reservation, victim buffer tokens, source select over four sources with the prefetch slot last
   * - ``dmsc_tag_check``
     - P1 to P3: array read and compare, ordering at P2, the P3 decision
   * - ``dmsc_tag_commit``
     - P4: the registered decision, the tag and directory array write, the syndrome of the logged entry
   * - ``dmsc_tag_data``
     - P4 to P7: eviction tracker allocation, snoop job and miss starts, data array access, the P7 merge, events and error reports
   * - ``dmsc_tag_decide``
     - the P3 decision: lookup, ECC replay, directory update, cache and directory victims, snoop plan
   * - ``dmsc_tag_decide_maint``
     - the P3 decision of maintenance scans and action passes, and the removed-host rules, over the request decision
   * - ``dmsc_maint_walker``
     - set scans, maintenance tracker allocation, action passes and drains for the maintenance engine
   * - ``dmsc_tag_arrays``
     - banked tag, RRPV and directory RAMs, the two SECDED codes per entry, the init walker
   * - ``dmsc_directory``
     - entry decode, pointer add and remove, the next entry of every way and of a miss, snoop targets and directory victim choice
   * - ``dmsc_directory_defer``
     - victim choice among recorded ways and the holders of a held way, for deferred evictions
   * - ``dmsc_directory_probe``
     - overflow probe start and the entry written from its result
   * - ``dmsc_tag_victim``
     - cache victim choice among the allowed ways and RRPV update for SRRIP with 2-bit RRPVs
   * - ``dmsc_line_buffer``
     - the two line buffer halves, the host data skid, the bank write queues toward the data array
   * - ``dmsc_send``
     - the send scheduler for read data and responses, with per-host admission, the P7 bypass for hits and the fill bypass

Trackers
--------

A slice has ``TRACKERS`` entries in three pools by index: requests first, then ``EVICT_TRACKERS`` eviction trackers, then ``MAINT_TRACKERS`` maintenance trackers. A request is accepted only when a request tracker is free. The free tracker is picked one cycle ahead, as the lowest-numbered request tracker that was free in the cycle before and was not taken in it, so a tracker that frees can take a request from the second cycle after its valid falls. The entry's index is also its line buffer entry and its home ID.

An entry is not a single state variable. It is a set of flags, each cleared by the event it waits for, and the entry completes in the cycle when none is left.

.. list-table::
   :header-rows: 1

   * - flag
     - set by
     - cleared by
   * - new
     - acceptance
     - ordering at P2
   * - waiting
     - joining a chain at P2
     - completion of the predecessor
   * - in pipe
     - issue at P0
     - leaving P7, or joining a chain
   * - first pass
     - acceptance, replay, or a directory state error
     - the decision at P4
   * - update pass
     - dirty snoop data, write data of a merge or of a WriteBack without a way, replay
     - the decision at P4
   * - snoop targets
     - the decision at P4, or eviction allocation
     - one bit per snoop response
   * - snoop data
     - a response that says data follows
     - both snoop data beats
   * - fill
     - a miss at P4
     - the memory fill
   * - bank writes
     - a push into a bank write queue
     - the bank write done report
   * - write data
     - WriteGrant decided
     - both write beats
   * - feed
     - WriteBack beats for a way held since the first pass
     - the push of the line into the bank write queue
   * - read data
     - a read's decision
     - the send, then the handshake at the slice output
   * - response
     - the decision
     - the send, then the handshake at the slice output
   * - CompAck
     - a ReadShared or ReadOwn decision
     - the CompAck from the requester

A tracker completes only after its read data or response has been taken at the slice output, so a later request to the same line cannot get its first response out ahead of it.

An entry asks for a pass when it is quiet (valid, ordered, not waiting, not in the pipeline) and settled (no snoop target or snoop data pending, no fill outstanding, no bank write outstanding). Read data leaves once the line is in the buffer and the snoop phase has ended. A WriteGrant for WriteNoSnoop waits until the snoop phase has ended and any dirty data is written into the cache, or into the pending-write table when the class's mask is empty.

The end of the snoop phase reaches that WriteGrant from a register, a cycle after the last answer, so the target count does not feed the send unit's response arbiter. New targets are set only by a pass, which keeps the entry in the pipeline while the register catches up. The send unit registers its response pick. The tracker hears of the pick, and the send unit reads the entry's host, rid and opcode, in the next cycle, and the pick is offered to the crossbar in that cycle when the response queue is empty, as before. The last pick is masked from the arbiter meanwhile, so a response can leave every cycle.

Chains
------

Every tracker ordered on a line is marked chained, and the last one of a line is the tail. At P2 a new request compares its line with every chained tail. If it finds one, it joins behind it: its waiting flag is set, its predecessor index is stored and the old tail hands over the tail mark. The operation then goes on down the pipeline as a killed operation that only returns its reservations at P3.

A waiting tracker wakes in the cycle its predecessor completes, and takes over the predecessor's recorded directory way with it. Each tracker stores its predecessor rather than its successor, so every waiting tracker watches one completion. The record is read from the predecessor's own registers by the stored index, so only the wake itself depends on the completion in that cycle.

A predecessor that waits for nothing but its CompAck hands off earlier. In the cycle the CompAck arrives, the tracker array wakes the waiter whose stored index names the acknowledged tracker, and loads it as the continuation candidate in place of the arbiter's pick, so its pass is offered to P0 in the next cycle. The predecessor completes in that next cycle, so the successor's P0 overlaps only the predecessor's last cycle, and its decision comes after the predecessor has gone. A ReadShared or ReadOwn ends at its CompAck in the interface specification (Ordering and races), so the successor's snoop to the predecessor's host still follows it. A host removal in the same cycle can turn the CompAck into a forget pass and holds the early wake back. A waiter copies its predecessor's recorded way in every cycle it waits, so the late wake does not reach the record's load.

When a tracker completes in the cycle an operation joins behind it, the joiner is still marked waiting. The tracker array keeps a registered copy of the last cycle's completions, and a waiter whose predecessor is in it wakes one cycle later and takes the record then. A completed tracker keeps its record bit until it is allocated again, which cannot happen before that cycle. This costs the joiner one cycle and keeps the completion off the P2 ordering path. No other operation can choose the way in the gap, because the set conflict check holds every operation on the same directory set out of P2 for the two cycles after the join.

The compare is split over two stages. At P1 the line, cache set and directory set of the operation are compared with every entry and registered. At P2 the results are qualified with the entries' current chain, record and pending-way state. An entry allocated between the two halves is masked, since its old line was compared. The set conflict check at P0 keeps any other operation on the same line out of this window.

Pipeline
--------

The pipeline takes one operation per cycle from three sources in priority order: continuations (a registered pick of the round-robin arbiter over entries that ask for a pass), the maintenance share (scans and action passes of the walker, with a share of one cycle in four when it asks) and new requests in acceptance order.

New requests pass through a two-entry register stage in front of P0, so the set conflict check compares registered addresses and not the tracker's queue read. A new request skips the stage only when the stage is empty and P1 to P3 are empty, since it then has no set to compare. A hit on an idle slice therefore keeps its latency, and a new request behind other operations waits one more cycle. The tracker counts a new request as in the pipeline from the cycle it leaves the queue.

.. list-table::
   :header-rows: 1

   * - stage
     - reads
     - writes
   * - P0
     - candidate fields from the tracker, sets of P1 to P3, bank of P3, reservation counts
     - victim token claim, eviction tracker claim, bank write claim
   * - P1
     - nothing
     - tag, RRPV and directory RAM read, tracker compare inputs
   * - P2
     - RAM rows, tracker compare results
     - raw compares and syndromes, the directory hit with its lowest matching way and index, ordering (order or join) to the tracker
   * - P3
     - P2 results, pending-way and recorded-way masks
     - decision, next rows, victims and snoop plan into P4 registers, and the P4 write's bank decoded one-hot for the tag, RRPV and directory RAMs
   * - P4
     - P4 registers
     - tag, RRPV and directory write, data array command, snoop job, miss, tracker decision, eviction tracker allocation
   * - P5
     - nothing
     - data array access
   * - P6
     - data array bank output
     - bank select, SECDED check and correction into the data array's read register, line buffer read for update passes
   * - P7
     - corrected line and its word classes, line buffer data
     - line buffer write or bypass send, victim buffer push, merged line into the bank write queue

Nothing stalls after P0. Each pass holds a victim buffer token from P0 to P3. We keep up to five entries reserved from the memory request unit as tokens, so a pass that does not need one returns it to our pool and the memory request unit never has to release a reservation. The return comes from the P3 decision and is registered before the pool takes it, and P0 counts the registered return as a free token, so no issue or reservation waits for it. Each first pass of a request holds a claim on a free eviction tracker from P0 to P4, and P0 issues it only while a free eviction tracker is left beyond the claims of the passes in P1 to P4. P4 chooses among the free eviction trackers of the cycle before, less the one it allocated in that cycle, so the choice starts from registers. A tracker freed in that cycle is seen a cycle late, which the claims allow for, since they count only trackers that were free at P0. Each update pass holds a slot of the update bank write queue from P0 until it pushes at P7.

Pass kinds
----------

There are two kinds of pass.

* A first pass runs the request's coherence action: lookup, directory update, snoop plan, cache allocation in an allowed way on a read miss or a granted WriteBack, and the miss request.
* An update pass writes the tracker's line buffer into the cache. It is taken for dirty snoop data (full line), for WriteNoSnoop data (merged under the byte mask) and for a WriteBack whose first pass found no allowed way. A hit reads the old line at P5 and the merged line goes to the bank write queue at P7. A miss allocates an allowed way for a full line, or writes the line around the cache to memory when it is a merged line, when its tracker allocates nothing, or when its class's mask is empty (see Classes). A full line that misses with ways in its mask but none allowed replays until one frees, as before.

Two update passes take nothing from the line buffer. A refetch pass drops a clean line whose data is uncorrectable, and a rewrite pass writes a line back after its read found a data error (see Errors).

Fill data and WriteBack data whose way was allocated or hit in the first pass go to the data array through the bank write queues without a pass. The way stays pending until the tracker completes, which is after every bank write it made.

Directory
---------

An entry holds a state (I, shared, broadcast, exclusive) and a pointer field, with one SECDED code over the tag and one over state and pointers. The pointer field is ``POINTERS`` slots of a valid bit and a host, or a bit per host when ``POINTERS`` is at or above ``HOSTS``. An exclusive entry keeps its owner in slot 0.

The entry is written in the first pass. A ReadShared that finds an exclusive owner sends SnpData and writes the owner and the requester as sharers at once, so the owner keeps a pointer even if it answers I. Adding a sharer to a shared entry whose pointers are all used starts an overflow probe. The first pass leaves the entry as it is, sends SnpData to the named hosts and answers the read at once, because the probe only decides how the entry records the sharers. The requester's tracker stays open and marks each probed host that answers shared. Its result pass, an update pass on its recorded way, writes the live named hosts back in their slots and the requester into the first free slot, or moves the entry to broadcast when every named host is still live. We find the start condition and the result in ``dmsc_directory_probe``, beside the directory, and the decision overrides the directory's next entry in both passes. When the owner and the requester do not both fit in the pointers, as with one pointer per entry, the owner gets SnpInv instead and the entry names the requester alone. The owner's dirty data is written into the cache as dirty before the tracker completes, or written around when the reader's class has an empty mask, like any dirty snoop data, and the read is answered with it.

Victim choice skips ways recorded by a tracker and takes invalid ways first, then shared, then exclusive, then broadcast or unreadable entries, with a rotating start. A victim that still names holders gets an eviction tracker, which is chained on the victim line in the same cycle, snoops the holders with SnpInv (every enabled host for broadcast or an unreadable entry) and writes any dirty data into the cache with an update pass, or around it when its class's mask is empty. When every way is recorded, the pass chooses among the recorded ways that hold a live entry and that no deferred eviction holds yet, with the same preference. A recorded way in I is left out, because it may be reserved for a request of another line while it still carries the evicted line's tag. The eviction tracker is allocated at P4 with the way as its held way, still waiting, and the tracker array registers the compare of the victim line with every tracker's line. At P5 it qualifies the compare with the current tails, or with a tail that completed at P4, and the eviction tracker settles. It joins behind a live tail, takes the record of a tail that completed at P4 and wakes, or wakes with no record when the line has no chain. The set conflict check keeps P2 ordering on the directory set out of both cycles, so the tail cannot move in between. The request keeps its first pass and waits on the eviction tracker instead of a predecessor. While the way is held, the P2 masks show it as recorded to every line but the victim line, so only a request for the victim line may allocate it. When the eviction tracker reaches the head, it takes a first pass that evicts whatever entry the victim line holds in the held way, writes the way as I and snoops the holders with SnpInv. It keeps a record only when the victim line's entry is in another way, so the line's later requests never inherit the reserved way. The decision of that pass wakes the waiting request with the way as its record, and the request allocates it in its next first pass while the snoops are still out. When every recorded way is already held, the request replays its first pass.

The heads of the chains that deferred evictions wait behind are first passes, and they need an eviction tracker claim to issue. A pass therefore defers only while the eviction trackers that hold a way, its own included, stay fewer than ``EVICT_TRACKERS``, and otherwise it replays its first pass as above. At least one eviction tracker is then free or busy with an eviction that ends after its snoops, so the chain heads get their claims in turn from the round-robin continuation arbiter, the held evictions proceed and a replayed request can defer on a later pass. The tracker array reports its holding eviction trackers, and P0 registers their count together with the deferral at P4 in that cycle. At P3 the deferral at P4 then selects one of two registered compares, so the decision reads only registers. The limit needs at least two eviction trackers, and every build has four or more.

Hosts covered by a tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~

The directory invariant counts a host as covered for a line while a busy tracker on that line covers it. A tracker covers each of its snoop targets until that host's snoop response arrives. A request tracker for ReadShared or ReadOwn also covers its requester from acceptance until a first pass that is neither replayed nor rerun writes the entry, and during an overflow probe until the result pass writes it. A granted WriteBack has taken its requester out of the entry in its first pass, so its tracker covers the requester until both data beats have arrived. Eviction trackers cover their snoop targets only. An entry whose tag code is uncorrectable is dropped, so the invariant does not hold for its line after that fatal error.

Errors
------

A nonzero syndrome in any tag entry, or in a directory entry during a first pass, makes the pass write the corrected entry and replay. The pass logs one failing entry and writes only that one, so a row with several failing entries takes one replay for each, and each is logged. The record's syndrome is taken at P4 from the per-way syndromes that the arrays return, by the way the record names. A tag whose address code is uncorrectable is dropped and reported as fatal. A tag whose state code is uncorrectable is written back as dirty and dropped, one such way per pass. A directory entry whose state code is uncorrectable is handled by the request that hits it: every enabled host gets SnpInv, the entry is written as I, and the request runs its first pass again once the snoops are answered. A directory entry that no request hits keeps its stored bits and is treated as a broadcast entry when it is chosen as a victim.

Data words of a dirty line with an uncorrectable error are returned with their poison bit set. At P7 a read that finds a correctable word, or an uncorrectable word in a dirty line, marks its tracker for a rewrite pass, unless dirty snoop data has already replaced the line. The rewrite pass is an update pass. On a hit it marks the way pending and reads the line again at P5, and at P7 the corrected line, with the poison of every uncorrectable word, goes to the update bank write queue with no byte from the line buffer. The line state is not changed, and a line that has left the cache since the read needs nothing. The read's data is sent as usual, and the tracker completes after the bank write, so the line's next request finds the corrected word. A flush action pass that writes a dirty line with a data error to memory and keeps it cached asks for a rewrite pass in the same way.

The pass that asks for a rewrite stores the error class of each word (none, corrected, uncorrectable) in a small RAM indexed by tracker, and the rewrite pass reads it back at P6. The rewrite reports only the words whose error is new since the read, so a second upset between the two passes is logged once and the read's errors are not logged again. A clean line that has gained an uncorrectable word since the read is not written. The rewrite reports it as uncorrectable on a clean line and sends its tracker to a refetch pass, as a read that finds the word would, so the line leaves the cache at once and no poison is written. Words that the flush found uncorrectable are the exception, because memory already holds them poisoned, and they are written with their poison.

Each slice reports its errors on three channels: the data channel, registered one cycle after P7, the tag and directory channel from P4, and the protocol channel from the tracker's message checks. The three can carry a record in the same cycle. Every channel passes through one more register at the slice's outputs, so a report reaches the error log one cycle after the channel forms it (two cycles after P7 for data, one after P4 for tags and the directory). The channels keep their timing against each other.

Every tracker entry checks a CompAck, snoop response or data beat against its own index, requester, snoop targets and expected data, and takes the message only if it passes. A message that no entry takes is dropped. The tracker array registers that error and the message's tracker index, and reads the line address by the registered index in the next cycle, so the protocol channel forms its record one cycle after the message and the record reaches the error log two cycles after it. An entry allocated in that cycle gives its new line address. No message index selects an address in the cycle it arrives.

A read that finds an uncorrectable word in a clean line drops the data at P7 and sends no bypass. Its tracker then asks for a refetch pass, an update pass that writes the way as invalid and sends a miss that fills only the line buffer, and the read is answered from memory without poison. Dirty snoop data that arrives before the refetch pass replaces it, since that line is newer than memory. A refetch that a rewrite pass asks for takes the same pass. The read's line is then already in the line buffer, so the read leaves from there if it has not left yet, and the fill only reaches the buffer. The drop, the rewrite request and the read's data result come from a copy of the double-bit flags that the data array registers beside its result, once for each group of 16 trackers and zero outside the read's group, and each tracker entry takes its own group's results.

The input ``release_failed`` clears the failed-write table and its overflow flag in one cycle. The maintenance engine drives it in the cycle after the release command starts and reports the command done in the same cycle.

Maintenance
-----------

The maintenance engine (``dmsc_maint``) runs one command at a time and moves every slice through the same phases. A range command walks the directory, drains, walks the cache, and drains again. A scrub walks the directory only. A removal first fences the port, waits until the port has handed on what the host sent, closes the host's waits, drains the trackers busy at the fence and the router, and then walks the directory. Each drain takes a snapshot of the busy trackers and of the pending-write table and waits until every entry in it has been idle once, so traffic that starts later never holds it. The background scrub is a directory walk that shows no busy and no done, and a command written meanwhile is held until it ends.

Each slice has a walker (``dmsc_maint_walker``) that issues set scans through the pipeline's maintenance share, one per cycle when the share is free. A scan is a pass without a tracker. At P3 ``dmsc_tag_decide_maint`` marks the ways whose line wants an action in this walk, and the walker takes the mask and the ways' line addresses at P4. A slot of the walker's result queue is reserved for every scan in flight, so results never wait. The queue's head is held in a register. Each marked way then gets a maintenance tracker from the ``MAINT_TRACKERS`` pool and an action pass on its line. Up to two allocated actions wait for the maintenance share, so one action can be allocated in every cycle. The action pass is ordered at P2 like a new request, so it joins the chain of any tracker on the line and runs when it reaches the head.

.. list-table::
   :header-rows: 1

   * - walk
     - marked ways
     - action pass
   * - flush, directory
     - exclusive entries in range
     - SnpData to the owner, the entry becomes shared with the owner still named
   * - invalidate, directory
     - live entries in range
     - SnpInv to the holders, or to every enabled host for a broadcast entry, the entry becomes I
   * - remove host, directory
     - pointer-mode entries that name the host
     - the host leaves the entry, and an exclusive line is poisoned by an update pass
   * - any directory walk
     - entries whose state code is uncorrectable, in range where the command has one
     - SnpInv to every enabled host, the entry becomes I, logged as type 5
   * - flush, cache
     - dirty lines in range
     - the line goes to the victim buffer and stays clean
   * - invalidate, cache
     - valid lines in range
     - a dirty line goes to the victim buffer, and the line becomes invalid

Dirty snoop data of an action pass is written into the cache by the tracker's update pass, as for any tracker. An action pass writes and records a directory way only when that way matches its line. The line's entry may have been evicted since the scan, and the eviction has then already invalidated the holders, so such a pass leaves the directory set as it is. A scan that finds a tag or directory error to correct takes the request decision, which writes the corrected set, and the walker scans the set again. Maintenance passes claim no eviction tracker.

The slice closes the waits on a removed host while the engine holds ``close_valid``. A CompAck wait ends, and the tracker takes one more first pass that takes the requester out of the entry again. A ReadShared thus ends without a directory change. A ReadOwn decided while the host was enabled has left its entry exclusive for the requester, so that pass turns the entry to I and sets the poison flag, because the granted data may already have been written at the host. Missing write data or snoop data, and a removed answer to a snoop of an exclusive owner, set the tracker's poison flag, and its update pass writes the line with every word poisoned. The poisoned words are written as zero, because a maintenance tracker's line buffer slot holds no data of the line and may never have been written since reset. A first pass of a request from a host whose enable bit is clear allocates no directory entry. When it snoops, it writes the line's entry as the pass would leave it, with the requester taken out, so a host its SnpInv invalidated is no longer named. When it snoops nobody, the entry is left as it was. A lost entry is written to I as for any other request, so the rerun that follows the invalidation of every enabled host finds I and completes.

A line flushed to memory stays cached, so a failed write would leave a good copy in the cache. The failed-write table is therefore also looked up at P1 with the pass's line, and a read that hits a line whose write failed returns every word poisoned.

A host's whole line written into the cache takes its line out of the failed-write table. The P7 stage raises ``m_whole_valid`` for every update pass that writes the tracker's line buffer into the cache, which holds dirty snoop data (from a request's snoop, a back-invalidation or a maintenance snoop) or a WriteBack's data. A WriteNoSnoop merge raises it only when its line buffer mask covers every byte. A granted WriteBack whose feed writes its data raises it at its first pass, from a flag set at P3. A rewrite pass keeps the old line and a line poisoned for a removed host stays poisoned, so neither raises it. The condition is taken from the registered P7 flags and the merge mask. The result is registered and reaches the memory request unit in the cycle after P7. The table applies the clear a cycle later, and its lookups ignore the entry from that cycle on. A later pass of the line is ordered behind the writing tracker, which completes only after its bank write, so its P1 lookup sees the clear. The pending-write table marks every write of the line it holds at that point, and the failure of a marked write is not entered, since the cache holds newer data. A failure that reaches the table in the same cycle as the clear is dropped for the same reason. A write around the cache needs none of this, because its own memory write clears or sets the entry when its response arrives.

The send unit reads the tracker's poison flag at the head of its output queue. A line whose dirty data was lost to a removed host leaves with every word poisoned and zero, as the update pass writes it into the cache, and counts as a poisoned read.

Classes
-------

The slice sees classes in three places: the request's class, the way masks and the charge. With every mask full, the allowed ways are the non-pending ways that the pipeline used before and no mask is empty, so no pass behaves differently at reset values.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``s_req_class``
     - in
     - ``DMSC_CLASS_W``
     - class of the request, beside ``s_req_host``
   * - ``class_way_mask``
     - in
     - ``CLASSES`` x ``CACHE_WAYS``
     - allowed ways of class c in bits c x ``CACHE_WAYS`` and up
   * - ``charge_valid``
     - out
     - 1
     - a pass charged memory lines to a class, in the cycle after its P4
   * - ``charge_class``
     - out
     - ``DMSC_CLASS_W``
     - the charged class
   * - ``charge_lines``
     - out
     - ``DMSC_CHARGE_LINES_W``
     - 1 or 2 lines

Class and no-allocate flag
~~~~~~~~~~~~~~~~~~~~~~~~~~

A new request brings ``s_req_class`` beside ``s_req_host``. The tracker array stores it by tracker index at acceptance, beside the entries, and keeps it for the life of the transaction, so replays and update passes use the class the request was accepted under. An eviction tracker allocated at P4 takes the class of the pass that allocated it. Maintenance trackers carry no class, and neither do scans and the forget passes of a host removal.

The tracker array also keeps a no-allocate flag for each request tracker. The pass that makes the cache decision sets it when it misses and its class's mask is empty. A replay or a rerun pass (the deferred-eviction pass or the lost-directory-state pass) makes no cache decision and never sets it, and once set it stays set until the tracker is allocated again. A miss whose mask has ways that are all pending leaves the flag clear. An update pass of a tracker with the flag set writes its line around to memory.

Mask copy and allowed ways
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice registers ``class_way_mask`` once (``CLASSES`` x ``CACHE_WAYS`` flops), and every pass reads its own class's mask from that copy.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - P1
     - the pass's tracker index goes to the tracker array, which returns the class and the no-allocate flag registered at P2, beside its address compare. They are not taken through the P0 source select, because that select ends the continuation pick's path, where synthesis of one slice failed by 26 ps when the class was muxed there
   * - P2
     - select the class's mask from the copy, AND it with the inverse of the pending-way mask, register both the selected mask and the allowed ways. Maintenance passes take every way
   * - P3
     - victim choice among the allowed ways (invalid first, then the highest RRPV). The age step is found from the allowed ways and added to every way of the registered mask, pending ways included, where before it was added to every way, so a full mask ages as before. A hit sets its own way's RRPV as before. A miss with no allowed way allocates nothing. A first pass that misses under an empty registered mask raises the no-allocate flag, and P4 drops it when the pass replays or reruns, so only the deciding pass sets it
   * - P4
     - the charge is formed from the registered decision (see Charges)

The mask copy is loaded every cycle, so a pass takes the mask that stood in the registers in the cycle before its P2. A way that a pass has allocated is pending until its tracker completes, so a mask change never takes it back. Lines in a way that leaves a class's mask stay and can still hit until another class allocates over them. P3 still chooses at most one victim from registered inputs. In synthesis of one slice of the large build (``make synth TOP=dmsc_slice``, the RTL of commit 88d0612) the worst slack is 153.0 ps with no failing endpoint. None of the 20 worst paths starts at the mask, the allowed ways, the class or the no-allocate flag. Most of them run from the P3 directory state into the P4 eviction address and directory row registers. The no-allocate decision is formed beside the P3 decision from the hit, the registered mask and the opcode alone, because setting it inside the decision, qualified with the directory's full-set and owner outputs, cost the directory row group about 165 ps in an earlier synthesis of one slice.

Write-around
~~~~~~~~~~~~

An update pass that misses, and whose tracker has the no-allocate flag or whose registered mask is empty, takes the path that already writes a WriteNoSnoop merge around the cache. The line buffer entry goes to the victim buffer with full strobes (the byte mask for WriteNoSnoop) and its address to the pending-write table. The victim buffer token that every update pass holds from P0 to P3 covers it, so nothing stalls after P0. The address enters the pending-write table in the cycle the line is pushed at P7, and the tracker completes only after it leaves P7. Until then it is the head of its line's chain, so the line's next request is ordered behind it, and that request's miss then finds the address in the table and waits for the write response.

The same path serves the dirty snoop data of a read that allocated nothing, the data of a WriteBack that allocated nothing, and the dirty data that an eviction tracker receives when its class's mask is empty. Each such write is one charged line. A line whose dirty data was lost to a removed host goes around whole, with the words that no write covered poisoned as the bank write would have them.

An update pass that misses with a mask whose ways are all pending takes neither path. It replays, as the release pipeline does when it finds no victim, and the replay is bounded because the pending ways belong to trackers of other lines. A maintenance tracker's update pass sees every way and replays in the same way.

Charges
~~~~~~~

P4 counts the memory lines that the pass issues, from the decision that P3 registered.

.. list-table::
   :header-rows: 1

   * - decision
     - lines
   * - miss read (fill), with or without allocation
     - 1
   * - dirty victim written to memory to make room
     - 1
   * - write-around of an update pass
     - 1
   * - refetch of a clean line after an uncorrectable data error
     - 1
   * - write-back of a tag whose state code is uncorrectable
     - 1

P4 forms the sum (zero, one or two) from its registers, with the class. A pass of a maintenance tracker, a scan or a forget pass charges nothing. The slice registers every nonzero sum at its boundary, so ``charge_valid``, ``charge_class`` and ``charge_lines`` leave the slice in the cycle after P4. A tag whose state code is uncorrectable is written back as a dirty victim and counts as one, charged to the class of the pass that found it. The pass is then repeated, so a request can be charged once for each such tag in its set.

Prefetch
--------

A prefetch arrives on the request input with opcode 6 and the prefetch bit set, like a new request, and runs as a request tracker with a prefetch flag. The interface specification gives its outcomes (Prefetch). With no prefetch in the slice no pass behaves differently from before, and at reset values none arrives.

.. list-table::
   :header-rows: 1

   * - where
     - prefetch work
   * - acceptance
     - ``s_req_ready`` is the free-tracker pick as for demand. ``dmsc_tracker_issue`` keeps a prefetch flag per request tracker and a registered budget bit, formed from the flags of the valid trackers plus a prefetch taken in the cycle. While the bit is set the prefetch takes the picked tracker and sets its flag. Otherwise it is taken and dropped in the same cycle, with no tracker, and counted as a slice drop. A freed prefetch tracker leaves the count from the second cycle after its valid falls, as it joins the free-tracker pick. A prefetch never enters the new-request queue
   * - P0 slot
     - the prefetch trackers that wait for their first pass are kept in acceptance order in a queue of ``PREFETCH_TRACKERS`` entries, each with the 5-bit cycle stamp of its acceptance. The head is the oldest, so only the head can reach the age limit. ``dmsc_tag_issue`` takes the head as a fourth source only in a cycle in which no continuation, maintenance operation or new request is offered and the new-request stage is empty. It passes the set and bank conflict checks and takes a victim buffer token, and claims no eviction tracker. A head that reaches age 16 without issuing leaves the queue at the end of that cycle, its tracker is freed and a slice drop is counted
   * - P1
     - reads as any first pass, the failed-write table lookup included. The tracker array returns the class
   * - P2
     - ordering. A prefetch that finds a chained tail on its line does not join. Its tracker is freed at the end of P2 and an order drop is counted, and the pass goes on as a killed operation that returns its token at P3. Otherwise it takes the tail mark, so later requests chain behind it. The class's mask and the allowed ways are registered as for any pass
   * - P3
     - ``dmsc_tag_decide`` has a prefetch branch after the ECC replay branch. It drops on a hit, an exclusive directory entry, a lost directory state, no allowed way, a line in the failed-write table, an overflowed failed-write table or a busy invalidate range command. The overflow flag comes from the memory request unit through a register in the tag check, so a prefetch that passes P3 in the cycle the flag rises gets a poisoned fill and installs nothing. A prefetch that finds an ECC error takes the replay branch's writes and log record and is dropped instead of replaying. Otherwise it takes the read miss's victim choice and aging, writes the tag in the PREFETCHED state with RRPV 3, and asks for the fill. It records the directory way of its line's entry when the lookup finds a live one, so victim choice passes over that way while the prefetch heads the line's chain and a waiter inherits it. It sets no snoop targets, no directory write, no read data and no response, and its directory outputs are masked from the row and from a removed requester's outcome
   * - P4
     - the tag write, the dirty victim's data array command and the miss start are those of a read miss, and the charge is formed as for one. A dropped prefetch counts an outcome drop here, and its tracker completes when the pass leaves P7, since nothing else is left for it to wait on. A demand first pass that hit a PREFETCHED way writes it CLEAN in the same row write that sets its RRPV, and counts useful. The first passes of a WriteNoSnoop and of a WriteBack that gets WbCancel write no cache row otherwise, so on a PREFETCHED hit they write the row with that way CLEAN and every RRPV as read. A granted WriteBack that hits a PREFETCHED way also leaves every RRPV as read, so the RRPV select does not wait for the directory's owner check. An ECC replay writes only its corrected entry and counts nothing. A pass that evicts a PREFETCHED victim, and an invalidate action pass on a PREFETCHED line, count unused
   * - P5 to P7
     - only a dirty victim's read and push to the victim buffer, as for a read miss
   * - fill
     - the fill goes to the line buffer and the bank write queue as for a read miss, and counts filled when the line buffer takes it. The tracker completes after the bank write. The memory request unit folds an ``rresp`` error, the ``ruser`` bits and a failed write of the line into the fill's poison bits, and a prefetch fill with any poison bit set is not written into the cache. The poison arrives late from that unit's failed-write lookup, so it only cancels the bank write queue push, and such a fill still waits for queue space like any fill to the cache. The tracker then takes an invalidate pass, which is the refetch pass without its read and writes the way invalid, and counts an outcome drop at its P4

An invalidate range command is busy for the prefetch decision from the start of its directory walk to the drain that follows its cache walk. A prefetch that passed P3 before the start is busy at the drain that ends the directory walk, so the cache walk finds its line.

.. list-table::
   :header-rows: 1

   * - output
     - width
     - counts, one cycle after the event
   * - ``pf_drop_slice``
     - 2
     - budget drops at acceptance and age drops at the P0 slot
   * - ``pf_drop_order``
     - 2
     - prefetches dropped at P2
   * - ``pf_filled``
     - 2
     - prefetch fills taken into the line buffer for the cache
   * - ``pf_drop_outcome``
     - 1
     - prefetch passes dropped at P4, and invalidate passes after a poisoned fill
   * - ``pf_useful``
     - 1
     - demand first passes that hit a PREFETCHED line
   * - ``pf_unused``
     - 1
     - PREFETCHED lines evicted or invalidated at P4

Killed prefetch passes
~~~~~~~~~~~~~~~~~~~~~~

A prefetch pass never holds another operation at P0. The conflict check forms, for each source, the stages of P1 to P3 whose set it shares (for P3 also its tag banks), and a conflict counts only against stages that do not hold the first pass of a prefetch. A continuation, a maintenance operation or a staged new request whose only conflicts are prefetch passes therefore issues in that cycle, and the prefetch passes it conflicts with are killed. A new request goes straight to P0, past the new-request stage, when P1 to P3 hold nothing but prefetch passes, and kills those whose set it shares in the same way. The prefetch slot itself never kills anything, because it issues only into a cycle that no other source wants.

A kill takes effect at once in the stage that holds the pass:

* at P1 the pass moves on to P2 marked killed, where it is not ordered, and is then killed at P3,
* at P2 the pass is marked killed at P3 (its ordering in that cycle is undone when its tracker is freed),
* at P3 the pass returns its victim buffer token, its P4 valid and the P4 tag and directory bank selects are cleared, so it writes nothing and starts no miss.

A killed pass holds no set or bank for the conflict check of later operations. The kills are registered in ``dmsc_tag_issue`` with the passes' tracker indices, and in the next cycle the tracker array frees those trackers. A tracker freed there is no longer chained or a tail when the operation that killed it reaches P2, so that operation never orders behind it. Each kill counts one order drop. A pass killed at P2 in the cycle in which it was dropped for a chained tail counts once.

Only a prefetch's first pass can be killed. The invalidate pass after a poisoned fill holds its set like any other pass. The checkers assert that a continuation, maintenance operation or staged new request whose only conflicts are prefetch passes issues, that the passes it kills are exactly those, and that the prefetch slot issues only in a cycle in which no other source offers.

The kill decision comes from the same set compare as the issue, so its new fan-out (the P2 and P3 kill marks, the P4 valid, the registered bank selects, the token release and the kill registers) all ends in registers. The tracker entries see the kill only from those registers. The P0 slot keeps each prefetch's line and host in its own entry, so its conflict check does not wait for a select over every tracker. Its age drop also reaches the tracker entries from a register, a cycle after the slot lets the prefetch go.

Prefetch taken over by a read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A prefetch tracker is takeable while it holds a pending way and waits for its fill, has not been handed over, and its fill is not taken in the current cycle. The P2 compare reports whether the chained tail on the pass's line is takeable, beside the chain hit. A ReadShared, ReadOwn or ReadOnce that is ordered at P2 and finds a takeable tail does not join. It is ordered as the line's new tail, and the prefetch tracker leaves the chain in the same cycle (its chained and tail marks fall). So the takeover applies only when the prefetch is the line's tail. A prefetch with a request chained behind it is never taken over, and a later read chains behind that request.

At P3 the read finds the line in the prefetch's way, which the prefetch wrote PREFETCHED at its own P4. The decision takes that way as a read miss takes a victim: the way is written CLEAN and becomes the read's pending way, the read asks for a fill and answers as a read miss, and the directory is updated as for any read. It counts a miss, and useful. P4 starts no memory read and charges no read, counts the line filled, and hands the prefetch's read over to the read (``handover_valid``, ``handover_from``, ``handover_to``). The prefetch tracker then drops its pending way and record and keeps only its fill wait. When the fill is taken for the read, the prefetch tracker completes without writing anything.

The prefetch's fill must not arrive between the read's P2 sample and the handover. The slice holds back a fill whose tracker is the prefetch while the read is at P3 and at P4, so the fill status seen at P2 still holds at P4. From the cycle after the handover the fill is offered as the read's. The memory request unit renames the fill (``m_fill_tracker`` is the read, ``m_fill_origin`` the prefetch), and the slice frees the origin tracker when the line buffer takes that fill. The memory read of a prefetch carries ``s_miss_prefetch`` from the tracker's prefetch flag, and the unit returns it as ``m_mrd_prefetch``.

A read whose pass does not take the prefetch over after all (an ECC replay or a directory rerun at P3) is still the line's tail. When its pass hits a way that a prefetch tracker holds pending, it replays until the prefetch completes, and then hits the PREFETCHED line. A read that arrives after the fill was taken chains behind the prefetch and hits when it completes.

The hit path keeps its depth. The PREFETCHED check is a compare of the hit way's state, which P3 already reads, and the CLEAN write rides on the hit's row write at P4. The two first passes that gain a row write on a PREFETCHED hit need no new hold, because P0 already holds the bank of every pass in P3. The P0 slot adds one term to the source select, steered by the valids that already exist, and its conflict check runs on the slot head's set in parallel with the others. An operation that meets only prefetch passes in P1 to P3 neither waits on the conflict check nor goes through the new-request stage for them, as described above.

Four paths of the prefetch kind are kept short for timing. The age drop reaches the tracker entries from a register, the takeover's fill hold at P2 is formed from registers alone instead of the entries' fill-taken compare, a poisoned prefetch fill only cancels its bank write queue push, and the RRPV select of a PREFETCHED write hit does not wait for the owner check.

The wide selects of the P3 decision sit behind the P4 registers. P3 registers the cache and directory rows without the new tags and the directory's next entries, together with the ways that take them (an allocated victim's one-hot way and ``dir_next_write`` after a line action or a removed requester has cleared it). P4 puts the new tags, taken from its own line address, and the next entries into those ways before the outcome of a removed requester. P3 also registers the line address of every directory way, and P4 picks the eviction address by the registered eviction way. The P3 decision therefore ends at a few way flops instead of fanning out over whole rows, at the cost of about 500 registers on the large build.

The slice adds a prefetch flag per request tracker, the budget bit, the slot queue, a prefetch bit at P4, the invalidate range busy flag and the six event registers. The allocation enables of the request trackers now also depend on the request's opcode and the budget bit, both a decode or a register deep.

Events
------

The snoop engine counts the snoops it sends in each cycle, and each job carries two flags from P4 that say whether it is a broadcast and whether it is a back-invalidation by an eviction tracker. The slice reports the three counts, each ``HOST_W + 1`` bits wide and one cycle after the snoops, as the counters take them.

Unit test
---------

The unit test in ``dv/unit/slice`` drives one slice with a host cache model per host, a memory model with out-of-order returns and an independent coherence model. Every read is checked against the last write in the line's coherence order, the single-writer invariant is checked every cycle and a watchdog bounds every request. The test runs directed flows first, then random traffic on 96 lines that share four cache sets and four directory sets, then writes back and reads every line. It also measures the read hit latency from acceptance to ``m_dat_valid``, which is 9 cycles.

The directed test in ``dv/unit/slice/directed`` uses the same host and memory models with fixed cases and checks the directory and cache contents after each one: the owner-to-reader handoff, broadcast victims with and without a recorded broadcast way, the deferred eviction of an all-recorded set, a WriteBack granted on a hit while misses take the other ways of its set, and the way partitioning cases below.

The busy-set test in ``dv/unit/slice/busy_set`` keeps the directory set full with hosts that never give a line back and a memory that answers after 200 cycles, so most first passes defer an eviction and the deferral limit above is reached again and again.

The random test ends its random traffic with a phase under drawn masks. One host moves to a drawn class every 250 cycles, and every 1,000 cycles each class gets an empty mask, a one-way mask, a random mask or every way. Every read is still checked against the model, and the lines charged over the phase must equal the memory reads and writes that the memory model saw.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - empty mask
     - a read, a WriteNoSnoop and a WriteBack miss of the class leave nothing in the cache and move one memory line each
   * - dirty line with no way
     - a class with an empty mask reads a line whose owner holds it dirty and the cache does not. The snoop data goes to memory in the same tracker (two lines charged), and a third host then reads it from memory
   * - every allowed way pending
     - the class's one way is held pending by an open reader, and the class reads a dirty line that the cache does not hold. The snoop data must reach memory while the way is still pending, and the line must not be cached afterwards
   * - one allowed way
     - three misses of the class each land in its one way
   * - disjoint masks
     - one class fills its half of a set, the other streams twice the set's ways through its half, and the first half keeps every line
   * - eviction class
     - a read of one class evicts a directory entry whose owner holds the line dirty, and the back-invalidation data lands in a way of the reading class

Each step compares the lines charged to each class with the memory reads and writes the bench's memory model saw during the step, and expects no charge to any other class.

The prefetch test in ``dv/unit/slice/prefetch`` uses the same host and memory models and feeds the request input as the router does. Demand is taken whenever there is any, and otherwise a one-entry prefetch register, which drops its entry after 16 cycles. A prefetch carries opcode 6, rid 0, its host and that host's class. Demand never uses rid 0, so any answer to a prefetch shows up as an answer with no request. Besides the read and invariant checks of the random test, the bench checks that:

* every snoop from a request tracker belongs to a demand request of its line, and a prefetch on its own sends nothing to a host and leaves the directory rows of the bench's sets unchanged,
* a line that turns PREFETCHED lies in a way of the mask of one of its prefetches' classes,
* no memory read of a line leaves while a write of the line is in flight, and a read flagged ``m_mrd_prefetch`` is of a line that a prefetch asked for,
* the outcomes counted never exceed the prefetches accepted, the prefetches accepted two cycles back less the outcomes counted never exceed ``PREFETCH_TRACKERS``, and once traffic has drained the accepted prefetches equal the four outcome counts, the fills equal the useful and unused counts plus the PREFETCHED lines in the cache and those whose tag was lost, and the prefetch reads equal the fills plus the poisoned fills.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - fill
     - one prefetch read, one fill and a PREFETCHED line, with nothing sent to a host
   * - request kinds
     - ReadShared, ReadOwn, ReadOnce, WriteNoSnoop and a WriteBack that gets WbCancel each hit a PREFETCHED line, count it useful once and leave it CLEAN or DIRTY. A CleanEvict counts nothing and leaves it PREFETCHED. A second read counts nothing and reads no memory
   * - replay
     - a read of a PREFETCHED line whose first pass replays for a corrected tag in another way of the set counts the line useful once
   * - P3 drops
     - a clean hit, a dirty hit, a line owned under an empty mask (exclusive entry), a class with an empty mask, a class whose one way is pending under another prefetch, and a line with a failed write each give one outcome drop and no prefetch read
   * - poisoned fills
     - a fill of stored poison and a fill returned with every word poisoned give an outcome drop and install nothing, and the next demand read is served from memory
   * - P2 drops
     - a prefetch behind a ReadShared that waits for its CompAck, and one behind a granted WriteBack whose data is held back, are each an order drop. After the WriteBack the next prefetch of the line is an outcome drop, and of two prefetches of one line exactly one fills
   * - takeover
     - a ReadShared, a ReadOwn and a ReadOnce that arrive while the prefetch's read is held send no memory read, get their data no later after the fill than a held miss does, and count filled and useful once. A WriteNoSnoop chains behind the prefetch and hits the filled line
   * - kill sweep
     - a read hit in the set of a prefetch accepted 1 to 8 cycles before it takes the unloaded hit latency every time, and at least one prefetch pass is killed with an order drop
   * - age drop
     - with a new request or continuation offered to P0 in each of the 16 cycles after acceptance, the prefetch is counted as a slice drop 17 cycles after acceptance and reads nothing
   * - tracker budget
     - with ``PREFETCH_TRACKERS`` prefetches waiting for held reads, the next prefetch is counted as a slice drop in the cycle after its acceptance, and the other request trackers all take demand misses
   * - unused
     - misses that evict PREFETCHED lines count each of them unused
   * - lost tags
     - a double-bit error in the tag state and in the address tag of a PREFETCHED line is logged (type 5 and type 4) when the line is next read, and the line counts neither useful nor unused

Random traffic then runs for 20,000 cycles, with demand in about a quarter of the cycles so that the prefetch register finds the input idle, and prefetches offered in 8% of cycles. At least 200 prefetches must enter the slice. Host h is in class h mod 4, and the four classes may use every way, the low half of the ways, one way and no way. Every memory line the phase moves must be charged, and every prefetch read must fill. Last, hits to one line are timed while prefetches are offered in 40% of cycles, and each must take the unloaded hit latency. The test runs on the small build, and as ``slice/prefetch/wide``, ``slice/prefetch/oddways`` and ``slice/prefetch/manyslice`` on those builds.

Directory monitor
-----------------

The top-level testbench keeps a shadow of every directory and of the hosts each tracker covers, so it can check the directory invariant on every cycle. Two bound monitors report to it through DPI-C imports. They are listed in ``rtl/checkers/monitors.f``, which only the top-level harness compiles, since the unit tests have no C++ side to receive the calls.

.. list-table::
   :header-rows: 1

   * - import
     - called
     - arguments
   * - ``dmsc_monitor_dir_write``
     - once for every directory way written by a pass, kept ways excepted
     - ``where`` (slice instance path), ``set``, ``way``, ``la`` (the line the entry now describes), ``state`` (``DMSC_DIR_*``), ``holders`` (bit h for every host the entry names, zero in I and broadcast)
   * - ``dmsc_monitor_cover``
     - when the hosts that a tracker covers change
     - ``where``, ``tracker`` (index in the slice), ``busy``, ``la``, ``hosts`` (bit h while the tracker covers host h)

Both describe the state after the same clock edge. The directory write is therefore reported one edge after the RAM takes it. The initialization walk is not reported, and the shadow is cleared with the block's reset instead.
