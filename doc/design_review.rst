Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and a second time later on the same terms. Each finding below gives the failing case, its severity, the fix the design now carries, and the test or run that covers it. Findings from the protocol models (M), from directed tests and surviving mutants (T), from the top-level corner tests (C), from the unit tests run in four states (S), from faults in error reporting found by reading the source (E), from synthesis (SY), from the review of the per-slice request offers, the line interleave and the tracker retiming (R), and from the review of the timing stage plans (RV) are listed with them.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Host A holds X dirty. B's ReadOwn takes A's data by SnpInv and forwards it, leaving the cache copy stale. B drops X silently as clean unique, and C's ReadShared reads the stale copy.
     - high
     - Dirty snoop data is always written into the cache as dirty before the tracker completes, ReadOwn included.
     - top-level test ``dr1_dirty_owner_drop``, and the case ``dirty_owner_silent_drop``
   * - DR-2
     - A and B share X. A's WriteNoSnoop snoops only B, so A keeps a stale copy, or as dirty owner loses its stores to a later WbCancel.
     - high
     - WriteNoSnoop snoops every holder, the requester included. Only ReadOwn leaves out its requester.
     - top-level tests ``dr2_sharer_write`` and ``dr2_owner_write``
   * - DR-3
     - A dirty eviction of X and a later write-around of X are both outstanding on AXI, which does not order them, so memory can keep the older data.
     - high
     - At most one write per line is outstanding. Its address stays in the pending-write table until the write response, and any read or write of that line waits.
     - top-level test ``dr3_evict_then_write_around`` with a reordering memory model, the random suites with reordering on, and the memory request unit test
   * - DR-4
     - A directory set holds one hot exclusive line and seven broadcast entries. A new ReadShared picks the hot line as victim, finds it active, retries and picks it again forever.
     - medium
     - Chain heads record their directory way and victim choice skips recorded ways. If every way is recorded, the eviction tracker joins the chosen way's chain.
     - ``make model`` run ``pipeline_one_way``, and the full directory set case of the slice unit test
   * - DR-5
     - A new request for X chains behind tracker T in the cycle T's CompAck frees it, so the request is never woken, or is woken by T's next, unrelated use.
     - medium
     - An operation that chains behind a tracker in the cycle it completes still waits, and wakes in the next cycle from a registered copy of that cycle's completions, taking the record that the completed tracker keeps until it is allocated again.
     - ``make model`` run ``pipeline``, the top-level test ``dr5_same_line_ack_sweep`` with CompAck timing swept, and the slice unit test's chain assertions
   * - DR-6
     - A dirty victim's write gets an error response and its entry is freed, so a later read returns old memory data with no poison and a flush reports success.
     - high
     - A failed address is kept in a failed-write table, later reads return poison until a full write succeeds or software releases it, and flush status reports the error.
     - top-level tests ``dr6_bresp_poison`` and ``flush_range`` (write error during a flush), and the memory request unit test
   * - DR-7
     - A double-bit error hits X's exclusive directory entry. The entry is dropped, B's ReadOwn sends no snoop, and A and B both hold X writable.
     - high
     - Tag and directory entries carry one SECDED code over the address and one over state and pointers. A state error assumes the worst, and an address error is fatal and uncontained.
     - error injection cases of the slice unit test (tag state, tag address and directory state double-bit errors)
   * - DR-8
     - An invalidate range holds every maintenance tracker, each chained behind a ReadShared that needs an eviction tracker, and the slice hangs.
     - high
     - Evictions and maintenance use separate tracker pools, and maintenance never holds an eviction tracker.
     - top-level test ``invalidate_range``, second part, with a bound on its run time
   * - DR-9
     - A ReadOwn from host A, queued at the router when A is removed, makes A owner after the removal walk has passed.
     - high
     - At the fence the port drops its queued requests, requests past it complete without directory change, the engine waits for the router to drain, and re-enable waits for the walk.
     - top-level test ``host_removal``, with requests of every host sent in each cycle around the fence
   * - DR-10
     - The bandwidth budget left out directory churn, and the pipeline load with a CleanEvict for every drop exceeds one pass per cycle.
     - high
     - Snoop completions without dirty data and fills take no extra pass, the eviction pool holds 16 trackers, and the budget counts eviction snoops. The target is measured with silent drops and reported with CleanEvict on every drop.
     - top-level test ``bandwidth`` on the large build
   * - DR-11
     - Hosts 1 to 4 share X, host 1 drops it silently, and host 5's read sends the entry to broadcast although only four hosts hold X.
     - high
     - The overflow probe removes hosts that answer I and goes to broadcast only if every pointer is live.
     - overflow probe cases of the slice unit test on the wide and sixteen-slice builds, and the top-level tests ``zero_broadcast`` and ``broadcast_counter``
   * - DR-12
     - The line buffer maps to a one-port RAM but takes up to five accesses a cycle, and a 256-bit beat cannot be written without a write mask.
     - high
     - Each buffer is two 256-bit halves of one-read one-write RAM, with fixed slots for the pipeline and skid FIFOs for memory and host data.
     - ``make synth`` on the large build with the macros mapped. The line buffer has no unit test of its own and is covered by the slice unit test
   * - DR-13
     - Two passes per miss and a victim buffer held until the write response cap each slice far below the memory ports' capacity.
     - medium
     - One pass per miss, fill data through a bank write queue, and victim data freed when the write data is accepted.
     - top-level test ``dr13_miss_bandwidth``
   * - DR-14
     - Victim choice, a 128-entry address compare and the retry decision chained in P3 take about 31 logic levels.
     - medium
     - Recorded-way and pending-way masks are computed in P2, tags are compared raw with an ECC replay, and the tracker compare spans P1 and P2.
     - ``make synth``, which still misses by 199 ps on other paths (listed as a known issue)
   * - R2-1
     - A double-bit error in an owned entry's state turns it into a broadcast entry. A ReadShared then snoops nobody and returns old data, and the owner's WriteBack is cancelled, losing the only current copy.
     - high
     - A directory entry whose state is lost sends SnpInv to every enabled host, writes any dirty data into the cache, and continues in I.
     - directory state error case of the slice unit test
   * - R2-2
     - A WriteBack hits way 2 and is granted, but only misses marked their way pending. Another miss takes way 2 before the data arrives, and the granted write is lost.
     - high
     - Every operation that will write the data array later without a new lookup marks its way pending, hits included, until the array write is done.
     - the case ``writeback_hit`` of the directed slice test, which holds the write data back while misses take every other way of the full set
   * - R2-3
     - Host A receives its read data and dies before CompAck, or promises snoop data and dies. Software removes A, the tracker never completes, and the removal waits forever.
     - high
     - At the fence, once accepted messages have drained, each slice closes every CompAck, write data and snoop data wait on that host, and poisons the line where dirty data is missing.
     - top-level test ``host_removal`` (CompAck owed, snoop data promised, WriteBack and WriteNoSnoop data owed)
   * - R2-4
     - CompAck and SnpResp share one response path into each slice. At the bandwidth target they need 1.2 messages per cycle into an output that takes one.
     - medium
     - CompAck and SnpResp travel on separate crossbars and each slice takes one of each per cycle.
     - top-level test ``bandwidth`` on the large build
   * - R2-5
     - A directory eviction's SnpInv is answered late with dirty data. A flush that starts meanwhile finds neither the entry nor the line, completes, and the data is written into the cache after it.
     - high
     - The flush finishes its directory walk, waits for every tracker busy at that point to complete, and only then walks the cache.
     - top-level test ``flush_range``, which starts the flush when the eviction's SnpInv has reached a slow owner
   * - R2-6
     - A memory port keeps failing writes. The failed addresses fill the pending-write table, the victim buffer fills behind it, and P0 stops every pass in the slice.
     - high
     - Failed addresses go to a separate table and the pending-write entry is freed on every write response. A full failed table sets a sticky flag that poisons every later read from memory.
     - the memory request unit test, which injects write errors until the failed-write table overflows and checks the poison that follows
   * - M-1
     - Found by the pipeline model. A read of Y records the only free directory way and a WriteBack of Y chains behind it. A read of X finds every way recorded, so its eviction tracker joins Y's chain. The WriteBack frees Y's entry, a read of Z takes the way, and the eviction tracker then overwrites Z's entry, so Z's sharers are no longer named.
     - high
     - A way chosen for an eviction that joins a chain is held for the victim line until the eviction tracker reaches the head.
     - ``make model`` run ``pipeline_one_way``, and the case ``dir_evict_held_way``
   * - T-1
     - With one pointer per entry, host A owns X and host B reads it. The owner and the reader do not both fit, so the entry goes to broadcast, and every owner-to-reader handoff costs a broadcast invalidation later.
     - medium
     - The owner is snooped with SnpInv instead of SnpData, its dirty data is written into the cache before the tracker completes, and the reader becomes the only sharer.
     - the case ``owner_to_reader`` of the directed slice test on the one-pointer build, the directory unit test, ``make model`` run ``protocol_one_pointer``, and the top-level test ``zero_broadcast`` with owner-to-reader migrations
   * - T-2
     - A directory set holds only broadcast entries, one of them recorded by an open reader. A victim choice that takes a recorded broadcast way evicts the open reader's line, and one that skips every broadcast way replays forever. Mutant m30 (the first) survived the slice test.
     - medium
     - None needed, the design skips recorded ways in every class. The test was missing.
     - the case ``broadcast_victims`` of the directed slice test, which kills m30
   * - T-3
     - Every way of a directory set is recorded, half by exclusive entries and half by broadcast ones. A deferred eviction that prefers the broadcast way snoops every host where one SnpInv would do. Mutant m37 survived the slice test.
     - low
     - None needed, the deferral unit prefers exclusive over broadcast. The test was missing.
     - the case ``recorded_victims`` of the directed slice test, which kills m37
   * - T-4
     - A build with 12 cache ways addresses the data array with the set row and the way concatenated, so the upper rows address past the bank depth, where the truncated address aliases lines of lower rows (reasoned from the source).
     - high
     - A line sits at row x ways + way in its bank, so every way count from 4 to 16 packs the bank without holes. For a power of two the product is a concatenation.
     - lint of the build with 12 cache ways and 6 directory ways, and the slice unit test and directed slice test on it
   * - T-5
     - The directory unit test expected a head to drop its record when its pass frees the entry, the directory to evict the held way in an eviction pass, and a ReadOnce from the named owner to go unsnooped. The design notes and the interface specification say otherwise.
     - none (test fault)
     - The test's model now follows the documented rules. The design was unchanged.
     - the directory unit test in all five variants
   * - T-6
     - A tag error record carries the syndrome of another way's entry, which is zero when the set holds an error-free way (mutant m38). No test compared a logged syndrome with the bits it flipped, and the specification did not define the syndrome.
     - low
     - None needed in the design. The interface specification now defines each code and the syndrome a record carries, and the tests compute the expected syndrome from that definition.
     - the corrected tag cases of the slice unit test (address and state codes), which kill m38, and the top-level test ``tag_bit_errors``
   * - C-1
     - A directory eviction chooses X while X's owner sends a WriteBack of it. If the home took both the SnpInv answer from the writeback buffer and the WriteBack data, or neither, X would be written twice or lost.
     - high
     - None needed. The eviction is ordered on the victim line, so a crossing WriteBack gets WbCancel, and a WriteBack ordered first leaves the entry in I for the eviction. The test found no fault on the builds it ran on.
     - top-level test ``dir_evict_writeback_race``
   * - C-2
     - Every sharer of a broadcast entry drops the line silently. If a ReadOwn or an eviction that empties the line left the entry in broadcast mode, every later invalidation of the line would broadcast.
     - medium
     - None needed. The entry returns to pointer mode, and a later round within the pointer count sends no broadcast snoop. The test found no fault on the builds it ran on.
     - top-level test ``broadcast_then_silent_drop``
   * - C-3
     - A double-bit error in a dirty data word is returned as data, or its poison is dropped by a later read. A single-bit error is counted again on every read because the corrected word is not written back. A tag error is handled other than the specification says.
     - high
     - The double-bit cases in dirty and clean words and every tag case behave as specified on the small build. A corrected data word was not written back, which C-7 fixed.
     - top-level tests ``dirty_double_bit_read``, ``dirty_single_bit_read`` and ``tag_bit_errors``
   * - C-4
     - Every request tracker waits on slow memory while WriteBacks and snoop data arrive. If write data or snoop data needed a free tracker, the slice would deadlock.
     - high
     - None needed on the small and sixteen-slice builds, where snoop and write data land in the buffers of trackers that are already held and every WriteBack completes once a tracker frees. On the 64-host build the returning fills overflow the line buffer (C-8).
     - top-level test ``trackers_full_writebacks``
   * - C-5
     - A request sent in the first cycle after the first request credit, after reset or after a reset in mid-traffic, is dropped or misrouted because some state is still in initialization.
     - medium
     - None needed. The test found no fault on the builds it ran on.
     - top-level test ``first_cycle_after_reset``
   * - C-6
     - Host A is granted a WriteBack of X and still holds the dirty line in its writeback buffer until it sends the data. The first pass has already written X's entry as I, and no busy tracker covers A, so for a few cycles A holds X without being named. The per-cycle directory check fails in every test with a WriteBack.
     - medium
     - The line's chain holds later requests until the data arrives, so no port sees a difference. The WriteBack tracker covers its requester until both data beats have arrived. The tracker coverage rule, the tracker monitor and the interface specification's sentence on granted WriteBacks say so.
     - the directory check of every top-level test, first seen in ``write_back``
   * - C-7
     - A single-bit error in a dirty data word is corrected in the data returned, but the corrected word is not written back. A second read of the line counts a second corrected error, and a later second flip in the word would be uncorrectable.
     - low
     - A read that finds a data error marks its tracker for a rewrite pass, an update pass that reads the line again and writes it back to its way through the update bank write queue with its state unchanged. The tracker completes after the bank write, so the line's next request finds the corrected word. The error-free read path is unchanged.
     - top-level test ``dirty_single_bit_read``, and the corrected data case of the slice unit test, whose second read must report no error
   * - C-8
     - On the 64-host build every request tracker holds a miss to slow memory while WriteBacks and snoop data arrive. When the fills return, the line buffer takes a memory fill it has no space for, and its checker stops the run.
     - high
     - No fix made for it. It was seen before the fill path changes of the line buffer, and ``trackers_full_writebacks`` passes on the wide build since those changes, so the case is covered but not explained.
     - top-level test ``trackers_full_writebacks`` on the wide build
   * - C-9
     - A double-bit error in a dirty data word is returned poisoned, but the poison is not written into the cache as the interface specification says. Every later read finds the error again and logs another uncorrectable error, which also sets the log overflow condition (reasoned from the source while fixing C-7).
     - low
     - The rewrite pass of C-7 also writes the words of a dirty line with a double-bit error back with their poison bit set, so the error is logged once.
     - the dirty data case of the slice unit test, whose second read must return the poison and report no error, and the top-level test ``dirty_double_bit_read``
   * - C-10
     - A scrub drops a directory entry whose address tag has a double-bit error, without a snoop, as specified. The host holding the line keeps a copy that no entry names, and the testbench's per-cycle directory invariant reports it on every build.
     - low
     - No design change. The fatal interrupt tells software that the line's coherence is lost. The scrub test lets the host's clean copy go before that scrub, which the home cannot see, so the invariant keeps checking every other line.
     - top-level test ``scrub`` on every build
   * - C-11
     - A double-bit error in a cache address tag, or a corrected tag, is logged with the way of the tag state error encoder, which is the set's last way when no state error is present, and not with the way that failed.
     - low
     - The record names the failing cache way: the dropped tag first, then a lost state, then the corrected entry.
     - top-level test ``tag_bit_errors``, which expects the way of the fatal tag record
   * - V-1
     - Host A receives a ReadOwn's data and stores into the line, then stops before its CompAck. The removal completes the ReadOwn as acknowledged without naming A, so the line keeps the value A was sent and A's stores are lost without poison, unlike a dirty line that A had acknowledged.
     - medium
     - None yet. The specification's removal table gives this outcome, and ``host_removal`` checks it as written. Poisoning the line would match the treatment of every other line that A could have written.
     - top-level test ``host_removal`` (the line owing a CompAck)
   * - V-2
     - A directory entry's error is found only by a request that hits it, so a cold entry with a single bit error can collect a second one.
     - medium
     - Specified: the directory scrub, on command and by the interval, corrects and writes back every entry it reads.
     - top-level test ``scrub``, which flips bits in the directory RAM model
   * - V-3
     - A reset arrives part way through a maintenance walk, and the engine or the registers keep state from the old command.
     - medium
     - Specified: the engine's control state is reset with the block, and ``MAINT_STATUS`` reads zero after reset.
     - top-level test ``maint_reset``
   * - V-4
     - A range command meets requests to its lines and lets a copy older than the command survive, or leaves memory behind a write ordered before the command.
     - high
     - Each maintenance operation takes its place in the line's order like a request, and the cache walk waits for the trackers busy at the end of the directory walk.
     - top-level test ``random_maint`` on every build
   * - V-5
     - A scrub finds a double-bit error in a directory entry's state. The error record (type 5) carries the line's cache set instead of the entry's directory set, so software looks for the entry in the wrong set. Every directory record, single-bit ones included, also takes its way from the cache side of the pass, which on the large build is way 15 of a set with 8 directory ways.
     - low
     - The P3 decision marks an error as a directory error and names the entry's directory way, and the flag is carried through the P4 registers to the error report, which then gives the directory set. This holds for errors found by requests, by scans and by the scrub's action on a lost entry.
     - top-level test ``scrub`` on every build, which expects the exact directory set and way of each record
   * - MT-1
     - A flush writes dirty line X to memory and keeps it clean in the cache, and the write gets an error response. X goes into the failed-write table, but a later read hits the clean copy and returns it without poison.
     - high
     - The failed-write table is also looked up at P1 with the line of every pass, and a read that hits a line whose write failed returns every word poisoned.
     - top-level test ``flush_range`` (write error during a flush)
   * - MT-2
     - A background scrub is running when software writes a command. Refusing it as busy would make a command fail for a reason software cannot see in ``MAINT_STATUS``.
     - medium
     - The command is accepted, shows busy, and starts when the scrub ends. The background scrub never shows busy or done.
     - the maintenance unit test, which runs commands across background scrubs
   * - MT-3
     - A scan finds a directory entry with a correctable error, marks the set's ways from the uncorrected row, and the actions then run on lines that the corrected row does not hold.
     - medium
     - A scan that finds an error takes the request decision, which writes the corrected set, and the walker scans the set again instead of using the mask.
     - the maintenance unit test (random retries), and ``scrub`` once the harness injects directory errors
   * - MT-4
     - The walker allocates a maintenance tracker in the cycle after another allocation, before the tracker shows busy, and hands the same tracker to two lines.
     - high
     - Trackers allocated in the previous cycle are masked from the free search.
     - checker ``a_no_double_alloc`` and the maintenance unit test
   * - MT-5
     - Scan results arrive at P4 in a burst while the action queue is full, and a result has nowhere to go because nothing after P0 may stall.
     - high
     - The walker reserves a queue slot for every scan it issues, and a second scan of a set reuses the slot of the entry that asked for it.
     - checker ``a_result_room`` and the maintenance unit test
   * - MT-6
     - A removed host owes the CompAck of a ReadOwn that has already named it owner. The removal walk then finds it as owner and poisons the line, although the request was to complete without a directory change.
     - medium
     - Closing the CompAck wait gives the tracker one more first pass that takes the requester out of the entry, so the walk no longer finds it.
     - top-level test ``host_removal`` (the line owing a CompAck)
   * - MT-7
     - A directory eviction back-invalidates a removed host that owned the victim line, and the port answers removed. The eviction tracker does not know the host was owner, so the line keeps its old data without poison.
     - medium
     - The directory marks an exclusive victim, and the eviction allocation carries the mark to its tracker, so a removed answer from the victim's owner poisons the line.
     - top-level test ``host_removal`` (an eviction of an owned line whose SnpInv is owed at the fence), and the directory unit test
   * - MT-8
     - Host A owns X and is removed. B's WriteNoSnoop of X snoops A, the port answers removed, and the tracker poisons X. B's write data then arrives, but its update pass writes every word poisoned again, so the words B wrote read poisoned, even under a full mask.
     - high
     - The tracker's update pass starts from an all-poisoned line and takes the host's poison for every word that the write mask covers in full. A removed owner's answer no longer drops the write's merge.
     - top-level test ``random_removal`` (small, seeds 1, 3, 4 and 7)
   * - MT-9
     - Host A drops X silently in UC, so the directory still names it owner, and sends a ReadShared for X, which turns the entry to shared. A is removed before its CompAck. The forget pass takes A out of the entry, and the walk finds nothing to poison, so later reads return X clean.
     - medium
     - A request's first decision records that its requester was the exclusive owner. Such a request is not forgotten at the fence, and its tracker poisons the line by an update pass.
     - top-level test ``random_removal`` (small, seed 5)
   * - MT-10
     - A maintenance line pass, or the forget pass of a removed requester, leaves X's directory entry live without a record. Another request in the set picks that way as its directory victim, and the eviction tracker starts a second chain on X while the first tracker is still on it.
     - high
     - A line pass that leaves its entry live records the way, as a request's first pass does, so victim choice skips it until the tracker ends.
     - checker ``a_one_head_per_line``, in top-level test ``random_removal`` (small, seed 11)
   * - MT-11
     - Host A's request reaches its first pass after A is removed, in a directory set whose ways are all recorded. The pass asks for a deferred eviction, which the removal suppresses, so the request waits for a reserved way forever, the line's later requests hang behind it, and the removal never ends.
     - high
     - A removed requester's request leaves the directory unchanged, so the full-set check applies only to enabled requesters and the request completes without a way.
     - top-level test ``random_removal`` on the manyslice and fullmap builds, seeds 1 to 4
   * - I-1
     - Host A sends a ReadShared and a ReadOwn just before it is removed. Their read data is held in the slice through the whole removal and leaves only when A is enabled again, so the rejoined host receives data for requests it never sent.
     - high
     - The host port's line queue let a line go only with an egress credit, which a fenced port never holds, so the lines it was to drop stayed queued, kept the slices from reading further lines for the host and left after re-enable. A fenced port now drops a queued line every two cycles.
     - top-level test ``host_removal`` on every build, and checker ``a_fenced_line_drop``
   * - C-12
     - Two line buffer feeds are granted in back-to-back cycles. The second grant sees the fill queue's ready from before the first feed's push, so its push finds the queue full, and the line buffer checker's fill-space assertion stops the run. It was seen on the wide build in ``trackers_full_writebacks`` with lines interleaved one at a time over the slices, a hash not yet merged.
     - high
     - No feed is granted in the cycle of the previous feed's push.
     - the line buffer checker in every top-level test; no test on the shipped hash reaches the case
   * - MT-12
     - Host A owns X. Host B's ReadOwn of X reaches its first pass after B is removed, snoops A with SnpInv and takes A's data, but the pass writes no directory entry, so the entry still names A as owner. A's later WriteBack of X is granted although A no longer holds the line, where the specification gives WbCancel.
     - high
     - The first pass of a removed requester that snoops writes the entry as the request leaves it, without the requester. One that snoops nobody leaves the entry for the walk, so a removed owner is still poisoned.
     - top-level test ``random_removal`` (fullmap, seed 3)
   * - T-7
     - The random removal test waited for the re-enabled host to hold all its ingress credits within 200 cycles, while that host's traffic spent them as they arrived. On the full-map build (seeds 1 to 3) and the one-slice build (seed 4) the count was never full.
     - none (test fault)
     - The test counts the credit pulses since re-enable against the initial credits, and checks at the end that every host holds all its credits. The design was unchanged.
     - top-level test ``random_removal`` (fullmap, seeds 1 to 4)
   * - I-2
     - A fenced port offers a removed answer for a snoop already at the host, and the slice is not ready. A snoop then reaches the port's empty snoop queue, and the port offers that snoop's answer in its place before the first was taken.
     - medium
     - The port holds an offered removed answer, and the choice between the queue and the table, until the slice takes it.
     - checker ``a_snprsp_stable``, in top-level test ``random_removal`` (wide, seed 1)
   * - T-8
     - On the wide build the leaving hosts had often given up every unique line before the fence, so a run could end with no owned line poisoned, and the test failed its own check that one was (seeds 2 and 3).
     - none (test fault)
     - If no removal has found an owned line by the last round, the last leaving host takes one by ReadOwn before it leaves. The design was unchanged.
     - top-level test ``random_removal`` (wide, seeds 2 and 3)
   * - T-9
     - Uniform random ReadShared from 16 hosts at a 90% hit rate sustained 69.6% of the host-port bandwidth (``large/bandwidth``). A host port offered the router only its oldest request, so a request that lost its slice's arbitration, or found the slice busy, held the later requests of its host for other slices, which then idled.
     - medium (missed target)
     - Each host port keeps its requests in slots with an age matrix and offers every slice the oldest request for it, and the router queues two requests per slice. Letting a host pass only the requests for slices whose router queue was full gave 69.6% again.
     - top-level test ``bandwidth`` on the large build (seeds 1 to 4), and the ``host`` unit test for per-slice order and for no request waiting on another slice
   * - T-10
     - The read offer took line buffer read data, steered by the line crossbar's arbitration in the same cycle, through the crossbar and the host port's beat multiplexer into the port's output register, too long for 360 MHz at the slow corner. A register added on that path would have cost the two-host ReadOwn miss its last cycle (80 of 80).
     - medium
     - The line crossbar registers the offered line at each slice input and moves the data a cycle after the handshake under the registered grant. The host port decides its beat in the handshake cycle and drives beat 0 of a line that finds it idle from the crossbar's register, so no cycle was added.
     - ``host`` unit test (crossbar with lagged data, port with line data only in the cycle after the handshake), ``hit_latency`` and ``ownership_contention`` on the small build, ``make synth TOP=dmsc_host_port``
   * - S-1
     - After reset the line buffer's feed index, the memory request unit's write response index and its two victim slot registers are undefined until their first write, yet each forms a one-hot mask every cycle. The mask is zero while its valid bit is low, but in a four-state simulation the unknown index makes the whole mask unknown, so the feed request and the victim buffer's used bits became unknown and the slice unit test hung in its first drain.
     - low
     - The four registers are reset.
     - slice and memory request unit tests, run in four states
   * - S-2
     - The register block decodes each write with a function that read the access and address signals inside its body. Such reads are not inputs of the always block or assignment that calls the function, so a simulator that follows the language only re-evaluates the decode when some other input changes. The interrupt enable then missed a write, although synthesis builds the decode correctly.
     - medium
     - The access and address are passed to the function as arguments.
     - register unit test, run in four states
   * - E-1
     - A pass finds a tag or directory error at P4 in the cycle that another pass finds a data error at P6, or a host sends a CompAck that no tracker expects in the cycle of any pipeline error. The slice reports one error per cycle, so the other is neither logged nor counted.
     - medium
     - Each slice reports on three channels (data, tag or directory, protocol) in the same cycle. The log counts every channel and orders them within a slice as data, tag or directory, then protocol.
     - slice unit test (data and tag errors in one cycle, stray CompAcks beside a data error), register unit test (several channels and slices in one cycle)
   * - E-2
     - Two entries read by one pass both fail. The record names the way of the entry the pass logs but carries the syndrome of the lowest failing way, and the other entry is corrected in the same write without being logged or counted.
     - low
     - The per-way syndromes reach P4, where the record takes the one of the way it names. The pass writes only the logged entry and replays, so each failing entry is logged by a pass of its own.
     - slice unit test (corrected tag in one way and lost tag state in another, each record checked for way and syndrome)
   * - E-3
     - A flush writes a dirty line with a corrected word to memory and keeps the line cached with the word still uncorrected in the array. The next read logs the same error again, and a word with a double-bit error stays stored unpoisoned.
     - medium
     - A flush that keeps the line and finds a data error gives its tracker a rewrite pass, which writes the corrected words, and the poison of the words the flush found uncorrectable, back into the array.
     - slice unit test (flush of a dirty line with a corrected word, then two reads that must report nothing)
   * - E-4
     - A dirty line's word with a corrected error takes a second upset between the read and its rewrite pass. The rewrite writes the word back poisoned and logs nothing, so the poison has no record.
     - medium
     - The read keeps the error class of each word per tracker, and the rewrite pass logs every word whose error is new since the read.
     - slice unit test (second flip in the same word when the read reports, then a type 7 record and a poisoned word on the next reads)
   * - E-5
     - A clean line's word with a corrected error gains a second flip between the read and its rewrite pass. The rewrite neither writes nor logs the line, and if the line is evicted before another read, the double-bit error is never logged or counted.
     - medium
     - The rewrite logs the new double-bit word as uncorrectable on a clean line, writes nothing and sends its tracker to the refetch pass that a read finding the word would take, so the line leaves the cache and the next request reads memory. A read still waiting in the line buffer leaves from there, and the refetch fill is not sent. The tag pipeline's checker asserts the record, the refetch and the missing bank write, and the tracker entry's checker that a read has one source.
     - slice unit test (second flip in the word when the read reports, then a type 6 record with the syndrome of both flips, the line no longer cached and one memory read before the next request), top-level test ``rewrite_clean_double`` on the small, wide and full-map builds
   * - MT-13
     - Host A's ReadOwn of X is granted, A writes X, and A is removed before its CompAck arrives. The slice takes the CompAck as given, and the pass that takes A out of the entry leaves X clean, so X keeps the value sent to A and A's stores are lost without poison.
     - high
     - The removal table treats a ReadOwn that owes its CompAck as exclusive ownership. The pass that takes a removed requester out finds the entry exclusive for it, turns the entry to I and poisons the line. A ReadOwn decided after the fence names nobody, so its pass poisons nothing.
     - top-level tests ``host_removal`` and ``random_removal`` (small, wide, fullmap, oneslice and manyslice builds)
   * - S-3
     - After reset the tracker entries' host, chain link, record way and live mask are undefined until their first write. The send admission reads the host of every entry in every cycle, and every pass carries its entry's record way and live mask, so in four states the admission and the pipeline's copies stayed unknown, although each is used only under a valid bit. The shifted one-hot selects of the memory request unit and the writeback feeder also gave an unknown vector for an unknown index with valid low.
     - low
     - The four entry fields are reset, and the selects come from a decode that gates each bit with its valid. The slice bench checks the entry fields and the admission in every cycle after reset, the pipeline's copies in every valid stage and the bank write queue head whenever it is valid.
     - slice, directed, sixteen-slice and wide slice unit tests, and memory request unit tests, run in four states
   * - T-11
     - With the slice unit models built by Verilator with ``--unroll-count 4``, the directed, odd-way and sixteen-slice benches hung. The cycle process wrote the snoop ready bits one by one in a loop of more than four passes, which stayed rolled, and only the last host's bit was updated, so snoops to the other hosts were never taken. No register relied on its start value.
     - none (test fault)
     - The bench builds the ready vector in a variable and writes it with one nonblocking assignment. The design was unchanged.
     - ``make test-model`` of ``slice/directed``, ``slice/directed/oddways`` and ``slice/manyslice`` with ``VERILATOR="verilator --unroll-count 4"``
   * - T-12
     - The common, register, host and maintenance unit tops ended the run once every done flag was set, and no test cleared its own flag. In a compiled model a flag can start at one, so a test could be cut short when the others finished.
     - none (test fault)
     - Every test clears its flag at time zero, and the tops check the flags only from the first clock edge. The design was unchanged.
     - common, register, host and maintenance unit tests
   * - T-13
     - An overflow probe that snoops every host above the lowest named one (mutant m38) passed the slice tests. The slice test's own build has as many pointers as hosts and never probes, and the wide build's probe case checked only the entry's final mode.
     - none (test gap)
     - The design was unchanged. The wide slice test records the hosts snooped by each probe and requires exactly the hosts the entry names, including one that dropped the line silently.
     - ``slice/wide`` unit test, which kills m38
   * - T-14
     - A scrub timer that starts background scrubs while its interval is zero, or never while it is set (mutants m44 and m45), passed the maintenance test, which only required some background scrub to run.
     - none (test gap)
     - The design was unchanged. The maintenance test fails any background scrub that starts more than four cycles after the interval went to zero, and ends its run on a command that does not finish rather than at the run's time limit.
     - ``maint`` unit test, which kills m44 and m45
   * - T-15
     - The tracker's continuation pick leaving reset valid with an unknown index (mutant m46) offers an unknown continuation in its first cycle. No functional check saw it, because no tracker is ready then.
     - none (test gap)
     - The design was unchanged. The slice bench requires the tracker's new and continuation offers to be known in every cycle after reset, which only the four-state run can fail.
     - ``slice`` unit test, which kills m46
   * - H-1
     - The slice hash scaled a 16-bit fold of the line address by the slice count and kept the top bits, so every aligned block of 8192 lines went to one slice. A sequential stream loaded one slice at a time, and the block was not address-interleaved over the slices as required.
     - medium
     - A power-of-two slice count XORs the line address in groups of log2(slices) bits, and other counts look up the residue of the XOR of its bytes in a constant table. Sets are taken above the slice bits, and tags keep the slice bits, so every line address is still rebuilt exactly.
     - ``host`` unit test (hash against its definition, and the spread of sequential and strided streams for 1 to 16 slices), top-level test ``large/sequential_read``
   * - H-2
     - With the sets moved above the slice bits in the tag pipeline, the trackers' P1 set compares still compared the low bits of the line address. The recorded-way mask that victim choice reads then missed a chain head's directory way, the directory picked that live entry as its victim, and the eviction tracker started a second chain on the line. An earlier attempt at the line-interleaved hash stopped on ``a_one_head_per_line`` in ``invalidate_range`` on the wide build. With the compares planted back on the low bits in a copy of the tree, the same checker stops ``slice/wide``, so this is taken as its cause.
     - high
     - The trackers compare the same set bits as the tag pipeline, the issue stage and the line buffer.
     - checkers ``a_one_head_per_line`` and ``a_one_tail_per_line`` in the ``slice/wide`` and ``slice/manyslice`` unit tests, which fire within 3000 cycles with the old compares
   * - T-16
     - ``errors_same_cycle`` swept the offset between two planted faults, and each run started from the state that the runs before it had left. Whether two reports met in one cycle then depended on that state. On the small build a double-bit error in a clean line and a single-bit directory payload error in one slice never met at offsets -4 to 8, and a wider sweep missed other pairings on the wide and full-map builds.
     - low (test fault)
     - Every run of a pair starts from a reset with the same two lines cached and sends its first trigger at the same cycle after the reset. Each fault is run alone to measure its latency to the log, and the pair runs at the offset where the latencies meet and at two offsets on either side, then further out until the reports meet. Two uncorrectable faults, which share an interrupt bit, are told apart by the log overflow interrupt.
     - top-level test ``errors_same_cycle`` on the small and wide builds, where every pair meets. On the full-map build a double-bit clean data error and a directory payload error of one slice still never meet, because their passes delay each other (known issue ``fullmap/errors_same_cycle``)
   * - SY-1
     - The one-read one-write RAM wrapper picked a row of macro tiles with an indexed part-select of the registered row. With a row count that is not a power of two the select can name a row past the last tile, where simulation gives X and synthesis any value.
     - low
     - Rows are picked by compare with each row number, so every select value gives a defined result (zero past the last row). The single-port wrapper got the same select.
     - ``make synth`` no longer warns about the read, and the common unit test with the macro models (130 by 600 is five rows of 128) passes
   * - SY-2
     - Synthesis of the large build missed 360 MHz at the slow corner. Every reported endpoint was a tracker's recorded way, reached from a tracker's valid bit through its completion, the wake of its successor and a second select by the woken tracker's index, or from the eviction address through 128 line compares, an index encode and the completion of the found tail.
     - medium
     - The recorded way is read by the stored predecessor index alone. An operation that joins a tail completing in the same cycle waits and wakes one cycle later from a registered copy of the completions. The victim-tail compare is registered at P4 and the deferred eviction tracker settles at P5.
     - ``make synth`` and ``make synth TOP=dmsc_slice`` (no tracker recorded way fails), the slice unit tests' chain and settle assertions, ``make model`` run ``pipeline``
   * - SY-3
     - One slice alone failed by 247 ps from the memory request unit's write response index through the pending-write table read into the failed-write table's compare and insert.
     - medium
     - The failed-write table applies each add or clear one cycle after it arrives. Lookups also compare the staged add, ignore an entry that a staged clear removes and see a staged overflow, so they answer as before.
     - ``make synth`` and ``make synth TOP=dmsc_slice``, the memory request unit tests and the failed table checker's ``a_failed_poisons``
   * - SY-4
     - After the tracker fix, one slice alone failed by 157 ps from the P3 directory match into the P4 directory row. The removed requester's outcome selected the request decision's entry by way, removed the requester, tested for an empty entry and wrote it back by way, all behind the request decision.
     - medium
     - The outcome is formed for every way of the row in parallel and the entry's way only picks one. This is not enough in the large build, where the group still fails by 64.9 ps (known issue ``maintenance-timing``).
     - ``make synth TOP=dmsc_tag_check`` (met, 77.4 ps), ``make synth`` (missed), top-level tests ``host_removal`` and ``random_removal`` (small)
   * - SY-5
     - On a later tree one slice failed by 187 ps from the P3 directory match into the P4 directory pointers (41 levels) and by 164 ps into the directory state. The match was encoded and the hit way's entry selected before the pointer add and the request's case, the written way was decoded into the row, and the removed requester's outcome and the maintenance row were built from that row.
     - medium
     - The directory forms the next entry of every way and of a miss in parallel, the request row takes each way's own entry under a per-way write from the way's own write and probe start, and the removed requester's outcome and the line actions are formed per way. The registered pass kind and the lowest match pick at the end, with no stage added. The per-way probe start reads the raw pointers where the probe unit reads corrected ones. They are equal in every first pass that is not replayed for an ECC error, and the directory checker compares the two starts, as it compares the per-way row and write way with the selected write.
     - ``make synth TOP=dmsc_slice`` (no P3 group fails), directory proof (``a_row_way``, ``a_row_entry``, ``a_row_probe``), ``directory`` and ``slice`` unit tests, top-level tests ``random_mix``, ``random_maint``, ``host_removal``, ``random_removal``, ``scrub``, ``ownership_contention`` and ``hit_latency`` on the small, wide and full-map builds
   * - SY-6
     - The large build and the layout build missed 360 MHz from the data array's read bank register. The bank select, the word check and correction, and the line buffer write, the hit bypass, the update merge, the tracker's refetch and rewrite flags and the error report that consumed the read all sat in the cycle after it (40 to 53 levels, -211.8 ps in the large build and -260 ps in the layout build).
     - medium
     - The data array registers the corrected line, its poison and each word's flags and syndrome at the end of P6, and every consumer moved to a new stage P7 with its control. The line buffer is read at P6 for merges, the update slot claims at P0 count P7, and a read hit takes 12 cycles instead of 11. The two-host ownership miss does not use the array read and stays at 80 cycles.
     - ``make synth TOP=dmsc_data_array`` (met, 237.7 ps), ``make synth TOP=dmsc_slice`` (no failing endpoint from the data array), data array unit tests, slice unit tests, top-level ``hit_latency``, ``ownership_contention`` and ``random_mix`` on the small and wide builds
   * - SY-7
     - One slice alone failed by 87 ps from a tracker's snoop targets through its response readiness, the send unit's 128-way response arbiter and the select of the winner's host, rid and opcode into the response queue, and by 18 ps from the data arbiter through the line buffer grant into the per-host line count. A first fix that only registered the pick then failed by 254 ps on the same arbiter's grant back into the trackers' response flags.
     - medium
     - The send unit registers its response pick, tells the tracker and reads its fields in the next cycle, and masks the last pick from the arbiter. A WriteGrant held for the snoops sees their end from a register. A line buffer read is counted against its host from the registered header. None of these is on the ownership handoff, which instead gains two cycles: a successor is woken when its predecessor's CompAck arrives and goes straight to P0 in the next cycle.
     - ``make synth TOP=dmsc_slice`` (no group from the trackers into the send unit, other groups still fail), the slice unit tests, the tracker proof, the entry checker's ``a_ack_last_completes``, ``a_response_fields_held`` and ``a_response_after_snoops``, and top-level tests ``ownership_contention``, ``comp_ack``, ``dr5_same_line_ack_sweep``, ``random_mix`` and ``host_removal`` (small and wide)
   * - SY-8
     - One slice alone failed by 32.6 ps from input ``s_snprsp_tracker`` to output ``error_la``. The snoop response's tracker index selected the tracker's line address for the protocol channel with no register before the error log, and in the large build the same select from the CompAck and snoop response crossbars failed into the log's first and last records.
     - low
     - Every error channel of the slice is registered at its outputs. All channels move by one cycle, so the order of one cycle's records and every count are unchanged, and a slice error reaches the log one cycle later.
     - ``make synth TOP=dmsc_slice`` (group gone), unit tests ``regs`` and ``slice``, top-level error, scrub and maintenance tests on the small and wide builds
   * - SY-9
     - Synthesis warned that the flop FIFO's head read could pass the end of a memory whose depth is not a power of two (the 108-entry new-request queue of the large build's tracker), where simulation gives X and the netlist any value. The read pointer wraps at the last entry, so no such read happened in use.
     - low
     - At such depths the head is picked by compare with each entry number, as in the RAM wrappers, so a pointer past the last entry reads zero. Power-of-two depths keep the indexed read.
     - the ``common`` unit test with flop FIFOs of 5 and 108 entries, the ``fifo`` proof at 3 and 5 entries, ``make synth TOP=dmsc_slice`` (no warning)
   * - SY-10
     - One slice alone failed by 215.8 ps from input ``s_snprsp_tracker`` into the protocol error address register and by 204.6 ps into the trackers' rewrite, update and other flags (31 to 35 levels). The snoop response's tracker index selected that tracker's targets through a 128-way select, and the result gated every entry and chose the error address. The send unit's response pick failed by 43.6 ps through the decode of its registered index and the 128-way arbiter's prefix, whose last select drove every grant and mask bit.
     - medium
     - Every entry checks a CompAck, snoop response or data beat against its own state, and a successor's CompAck wake reads its predecessor's own check. A dropped message's error and index are registered and its address is selected in the next cycle, so a protocol error reaches the log one cycle later and no answer or CompAck path gains a cycle. The round-robin arbiter keeps its last winner as an index and picks by a tree, with the same grants. The send unit masks its last pick from a one-hot register.
     - ``make synth TOP=dmsc_slice`` (met, 48.9 ps), the ``slice``, ``slice/wide``, ``slice/directed``, ``regs``, ``common``, ``host`` and memory crossbar unit tests, the tracker proof with ``a_no_message_error``, the send checker's ``a_pick_onehot``, top-level tests ``ownership_contention`` (78 of 80), ``errors_same_cycle`` and ``random_mix`` on the small and wide builds, and ``comp_ack``, ``snoop_inv``, ``snoop_data``, ``dr5_same_line_ack_sweep``, ``error_record_entry``, ``host_removal`` and ``random_removal`` on the small build
   * - R-1
     - With the line interleave, ``wide/random_removal`` timed out on seed 1: a leaving host that had stopped answering snoops got its delays back for one ReadOwn, but the host model answered snoops in order, so the new snoop queued behind ones that were never answered. Seed 4 found no owned line, because every unique line of the leaving hosts was a ReadOwn still owing its CompAck.
     - medium (test fault)
     - The test holds back only the CompAck of its own ReadOwn on the host that stops answering, and such a ReadOwn counts as owned under the removal rule of MT-13.
     - top-level test ``random_removal`` seeds 1 to 4 on the small, wide, full-map, one-slice and sixteen-slice builds
   * - R-2
     - The register description still gave the tag code's data bits as the line address bits above the cache set, while the tags now keep the slice bits below the set. A model written from it would compute wrong syndromes.
     - low
     - The tag and directory tag rows name the tag of the interface specification (Sets and tags).
     - top-level tests ``tag_bit_errors`` and ``fault_inject_smoke``, whose syndromes come from the testbench's own tag layout
   * - R-3
     - The specification said a request credit returns when the request leaves its ingress queue. Eight requests of one host can leave for eight slices in one cycle, and credits return one per cycle, so the last arrives seven cycles later.
     - low
     - Channels and credits states that credits return one per cycle and how late the last can be.
     - ``host`` unit test, top-level random suites with credit checks
   * - R-4
     - The host port checker's route assertion from the per-slice offers and the new slice hash from the interleave did not merge: one kept the old multiply hash and the other read a route signal that no longer exists.
     - low
     - The assertion checks each slice's offer against the interleave's hash function.
     - the checker lint of every build and every top-level test with the checkers bound
   * - R-5
     - With a power-of-two slice count every cache tag and directory tag kept the slice bits below the set, which the slice hash implies from the slice index and the bits above them (3 bits of each tag in the large build, about 7% of a tag RAM).
     - low
     - Tags leave those bits out when the slice count is a power of two and keep them otherwise. Wherever a tag becomes a line address again (cache victims, directory evictions and their back-invalidations, the walkers' scan results and the records of errors found by a scan), one function of the tag pipeline rebuilds the low bits as the slice's own index XOR the groups above them. The tag code's data bits change with the tag, and the register description and the testbench's tag layout follow the interface specification (Sets and tags).
     - unit tests ``slice`` and its variants, top-level tests ``slice_spread``, ``random_mix``, ``random_maint``, ``flush_range``, ``invalidate_range``, ``scrub``, ``tag_bit_errors``, ``dir_evict_writeback_race`` and ``host_removal`` on the small, wide and sixteen-slice builds, the same tests but ``slice_spread`` on the one-slice build, and ``fault_inject_smoke`` on the small build
   * - RV-1
     - A remove-host walk scans a set and marks a line the host shares and another line in the last directory way that it owns. The shared line's entry is evicted by a read of a new line before its action pass. With no match, the action took the entry encoder's fallback index, the last way, as its entry, cleared the owned line's entry without poison and recorded that way for the wrong line, so the owned line later read unpoisoned. With six directory ways there is no such fallback way, and the owned line's poison pass then wrote the line from its tracker's line buffer slot, which nothing had written, so the bank write queue head and the line's poison bits read back unknown in four states.
     - high
     - A line action writes and records a way only on a real match, so a line with no entry leaves the directory as it is. A poison pass writes zero in its poisoned words. The maintenance decision's checker asserts that a line action writes no way without a match.
     - ``slice/directed/removal`` (8 directory ways) and ``slice/directed/removal_oddways`` (6 directory ways) unit tests, run in four states
   * - RV-2
     - A request of a removed host finds its line's directory entry with a lost state. The pass sent SnpInv to every enabled host and logged a type-5 record, but the removed requester's outcome kept the entry as read, so every rerun did the same again, the request never completed and the removal never ended.
     - high
     - The removed requester's outcome writes a lost entry to I with no pointers, as any request's first pass does, so the rerun finds I, snoops nobody and completes. The maintenance decision's checker asserts the write.
     - top-level test ``removal_lost_entry`` on the small, wide and full-map builds (one SnpInv at each enabled host and one type-5 record)
   * - RV-3
     - A clean line's read corrects word 6 and marks a rewrite. Before the rewrite, word 1 takes a single-bit upset and word 4 a double-bit one. The plan logged the syndrome of the first new double-bit word (word 4), where the specification gives the lowest word the record reports (word 1). The rewrite's record type also followed the update flag, which every rewrite has, so a clean line would have been logged as dirty.
     - low
     - The rewrite's record takes the lowest word among its new single-bit and double-bit words, and its type follows the line's own dirty bit.
     - slice unit test (type 6 record on a clean line), top-level test ``rewrite_clean_double``
   * - RV-4
     - Leaving the implied slice bits out of a tag moves every tag bit above them to a lower data bit of the tag code. On the large build, a flip of the stored bit that holds line address bit 15 would log syndrome 0x07 where the tag code of the specification gives 0x0E, and a testbench that follows the RTL's layout would not notice.
     - low
     - The specification's tag layout and tag code (interface specification, Sets and tags, and the register description's code table) changed first, and the testbench's syndromes come from that layout.
     - top-level tests ``tag_bit_errors`` and ``fault_inject_smoke``

Way partitioning and bandwidth regulation
-----------------------------------------

The plan for host classes, way masks and the bandwidth regulator was reviewed before design work on the same terms, by one reviewer with the requirements and the whole plan. We recomputed the budgets at reset values and they hold: the read hit still leaves in cycle 12, two-host ownership still takes 78 of its 80 cycles, the bandwidth target is untouched, and the new registers fit in the existing 4 KiB space. WP-6 to WP-8 were found while the specification was written from the fixed plan. WP-9 to WP-17 came from a later review of the specification, which worked cases through it and checked the design notes against the release RTL. That review also showed that the first fix of WP-8 changed behaviour at reset values, and WP-8 below gives the finding and the fix as they now stand.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - WP-1
     - Host A holds X dirty and the cache holds no copy. Host B, whose class has an empty mask, reads X. The pass allocates nothing and snoops A, which returns the data and keeps X in S. The data reaches B but has no way to go into, so A and B hold X clean while memory is stale, and the next reader gets the old value. ReadOnce and ReadOwn fail the same way.
     - high
     - Dirty snoop data for a tracker whose class has an empty mask is written around to memory by its second pass, through a victim buffer entry reserved at P0 and the pending-write table, and charged to the class. The tracker stays ordered on the line until the write is in the table, so the next read of the line waits for the write response.
     - top-level test ``wp1_no_allocate_dirty_snoop`` (empty mask reads of each type, a third host reads after, and all-pending reads that wait for a way), the protocol model run ``protocol_no_allocate``, which passed, and the same run with the write-around removed, which reports the stale read
   * - WP-2
     - The throttle was an AND on the port's offer, so an offered request could be taken back. On the 64-host build the other hosts of a class throttle it again each time the count reaches zero, and a host whose round-robin turn never falls in an open cycle waits forever.
     - high
     - An offer is never withdrawn. The throttle holds back only requests that have not been offered, and the wait bound runs to the router's acceptance.
     - top-level test ``wp2_starved_host`` on the 64-host build, and the host port checker's assertion that an offer stays until it is taken
   * - WP-3
     - The wait bound was taken from the debt when the throttle rises, but requests in flight keep charging after it. One host at rate 1 and burst 0 that sends ten misses in ten cycles waits about 20,000 cycles, against 3,072 in the plan.
     - medium
     - The bound starts from the debt floor: (floor + 1 line) x 1,024 / rate, plus the router's fairness bound.
     - top-level tests ``wp3_wait_bound`` and ``bw_accuracy``, which measure the longest hold against the bound
   * - WP-4
     - A directory eviction's back-invalidation returns dirty data, which an update pass writes into the cache. That pass had no class, so it could choose and age a way of any class, and its memory write was charged to nobody.
     - medium
     - An eviction tracker takes the class of the request that created it. Its data goes into an allowed way of that class or is written around, and the lines are charged to that class.
     - top-level test ``wp4_evict_disjoint_masks``, and the bound checker that every allocated way is in its class's mask, on every random run
   * - WP-5
     - With four classes, software writes 6 into a host's class field. The host's requests carry class 6, the mask and throttle selects read past their tables, and the host may block forever or allocate under an undefined mask.
     - medium
     - A write of ``CLASSES`` or more leaves the field unchanged. The other fields of the same word still take their values.
     - top-level test ``wp5_class_out_of_range``, which writes every out-of-range value on every build
   * - WP-6
     - The fixed wait bound counts from the start of the hold. A request of the class that waits in a same-line chain makes its charge only when it reaches the head, which can be late in the hold. At rate 1 a class whose count stands at the floor when the hold starts, and that is charged two lines just before the count reaches zero, waits 2,048 cycles more, about 1,020 past the bound.
     - low
     - The specification states the bound from the later of the hold's start and the last charge of the class during the hold. It is the plan's bound whenever no charge arrives during the hold.
     - top-level tests ``wp3_wait_bound`` and ``bw_accuracy``
   * - WP-7
     - The plan allows one request per host past a throttle. A host port offers each slice its oldest request for that slice, so a throttled host can still have one offered request taken at every slice, up to eight on the large build.
     - low
     - The specification counts one offer per host and slice, and the window bound takes the lines in flight from the requests outstanding and those the ports can accept in the four cycles of the throttle path.
     - top-level tests ``bw_accuracy`` and ``wp2_starved_host``
   * - WP-8
     - The first fix of WP-1 wrote data around whenever a pass found no allowed way, also with every mask full. At reset values a WriteBack that finds every way of its set pending, dirty snoop data for a read or a WriteNoSnoop that allocated nothing, the dirty data of an eviction tracker, and the dirty data of a flush or a scrub then went to memory, where the release design waits for a way and retries. That changed cache contents, the ``HITS``, ``MISSES`` and ``EVICTIONS`` counts and memory write traffic at reset values. The lost dirty data that WP-1 fixes never happens in the release design, because it waits.
     - medium
     - Data is written around only when the class's mask is empty. With ways in the mask that are all pending, a read is served without allocating, and a write or dirty snoop data waits for a way and retries, as in the release design. The wait is bounded because the pending ways belong to trackers of other lines. The no-allocate flag is set only by the pass that makes the cache decision, never by a replay or a rerun pass. Maintenance passes use every way, so they never write around. Nothing changes at reset values.
     - top-level test ``wp_all_pending`` with full masks and with a two-way mask, and the existing random suites at reset values
   * - WP-9
     - The class was stamped when a request arrived at its port, but the port was gated by the throttle of the host's current class. Host 3 is moved from class 3, unregulated, to class 5, which is 200 lines in debt at rate 1. A queued request stamped 3 is then held for about 204,800 cycles, and the watchdog of an unregulated class fires. Moved into class 5 and back every 30 cycles, host 3 sends requests stamped 5 under class 3's open throttle, and class 5 exceeds the window bound by more than a factor of three.
     - medium
     - A request takes its class when its port first offers it, from the port's class register, and the port latches the class with the offer. Each new offer is gated by the throttle of that same class. A class write with its access phase in cycle n applies to offers first made from cycle n + 2, and requests still queued take the new class.
     - top-level tests ``wp_class_change``, ``bw_accuracy`` and ``random_classes``
   * - WP-10
     - A class whose requests all hit was said never to be charged. A hit that needs a directory entry can evict an exclusive entry of another class's host. The eviction tracker takes the hit's class, places the dirty data in the hitting class's ways, and is charged when it allocates over a dirty victim. At rate 1 and burst 0 the class is then throttled about 1,024 cycles per line, and another class's data sits in its partition.
     - medium
     - The interface specification states the exception. A pass that hits is never charged, and a directory eviction tracker created by a hit charges its class for the dirty data that its back-invalidation returns when placing it allocates over a dirty victim or writes it around. ``bw_all_hits`` runs with no other class's dirty lines behind its directory evictions.
     - top-level tests ``bw_all_hits`` and ``random_classes``, which draws the cross-class case and expects the charges
   * - WP-11
     - Older sections said that dirty snoop data, the data of a back-invalidation, the one-pointer handoff and the recovery of a lost directory state always go into the cache, and that a poisoned line reaches memory when it is written back. With an empty mask, host B takes a line from owner A by ReadOwn and drops it silently. A third host's read, which those sections expect to hit, misses and is served from memory.
     - medium
     - Each of these statements names the write-around of an empty mask. Flush and scrub passes use every way and never write around.
     - top-level tests ``wp1_no_allocate_dirty_snoop`` and ``wp_empty_mask``
   * - WP-12
     - The release port holds every offer while its oldest request is illegal. A host sends a read for a slice whose router queue is full, an illegal opcode, and a read for another slice. When the first read is taken, the younger offer is withdrawn, although the specification said that only removal withdraws an offer, and the host port checker would fire in any error test with a younger offer.
     - low
     - The hold is kept and stated as the second exception, until the port has sent the Error response. It clears the offer flags, so the held requests are offered anew under the class and throttle that stand then. The host port checker allows exactly the fence and this hold, besides reset.
     - top-level test ``wp_illegal_head``, and the host port checker on the protocol error tests
   * - WP-13
     - The first enabled update took the burst that stood in the update before it. A write from reset of ``ENABLE``, ``BURST`` 1,000 and ``RATE`` 10 started the class with 64 lines of credit, not 1,000, and the formula and the prose disagreed.
     - low
     - The first enabled update after a disabled one starts from B x 1,024 of the burst written with the enable. The regulator keeps one bit per class that records a disabled update, and selects ``burst * 1024``, which it already forms.
     - top-level test ``bw_enable_toggle``, and ``dv/unit/regulator``
   * - WP-14
     - The write-back of a tag with an uncorrectable state is charged one line to the class of the pass that found it, and the pass is repeated. A read that meets k such tags in its set and then misses over a dirty victim with an eviction tracker is charged 3 + k lines, past the three lines per request that the window bound assumed, and a read that hits is charged. The charge table also left out a second pass that allocates over a dirty victim.
     - low
     - The charge table gives both rows. A request and its eviction tracker charge at most three lines plus one for each such write-back, and the window bound gains one line for each such write-back charged to the class in the window.
     - top-level tests ``bw_lost_state_charge`` and ``bw_accuracy``
   * - WP-15
     - The design notes registered only the allowed ways (mask and not pending) at P2 and used them for aging, so P3 had no mask bit for a pending way and could not age exactly the ways of the mask. If P3 read the live copy instead, a pass whose P2 saw mask 0x00FF and whose P3 saw 0xFF00 would age another class's ways under its miss.
     - low
     - P2 registers the selected mask beside the allowed ways, ``CACHE_WAYS`` more registers per slice. P3 chooses the victim among the allowed ways and adds the age step to every way of the registered mask, pending or not. The design notes, the slice notes and the state count agree.
     - ``dv/formal/victim_mask.sby``, and top-level test ``wp_mask_change``
   * - WP-16
     - The register map gave every class's mask and limit a reset value, while registers of classes at or above ``CLASSES`` read zero. On the small build ``CLASS_BW4`` reads 0, and a reset test written from the map expects 0x00400400.
     - low
     - The map's reset column gives each value for classes below ``CLASSES`` and 0 above, and does the same for the hosts of ``HOST_CLASS``.
     - top-level test ``bw_reset``
   * - WP-17
     - Three timing figures were loose or missing. ``CLASS_LINES`` was given as seen from n + 3 after a charge, while the design shows it from n + 2. The ports were said to gate no later than n + 4, while the design gates from n + 3. No figure was given for releasing held requests after a disable or after the count returns to zero.
     - low
     - ``CLASS_LINES`` is seen by a read with its setup phase in cycle n + 2. The ports gate from cycle n + 3. A count that returns to zero or above in the update at the end of cycle m lets the ports offer from cycle m + 2, which is cycle n + 3 for a disable written in cycle n. The interface specification and the design notes give the same cycles.
     - top-level tests ``bw_enable_toggle``, ``wp3_wait_bound`` and ``bw_accuracy``

Stride prefetcher
-----------------

The plan for the stride prefetcher was reviewed before design work on the same terms, by one reviewer with the requirements and the whole plan. No coherence or data fault was found, because a prefetch is kept from every place where memory can be older than the line: a host owner, a dirty cache line, an ordered tracker, the victim buffer, and a pending or failed write. The review recomputed the budgets and found that they hold except for the regulator bounds (PF-2). The fixes below are in the interface specification and the design notes. The rows say which of the tests that cover them are written. Their results are in the known issues.

PF-6 to PF-13 came from a second review of the specification and the slice's stage plan, before the RTL and on the same terms, which also read the slice RTL that the plan extends. It recomputed the budgets with prefetching on. A read hit that meets a prefetch pass leaves by cycle 15 at worst, within the target's 16, and the regulator bounds and the demand tracker budget hold, but the two-host ownership bound does not (PF-6, PF-7). The fixes of PF-6 to PF-13 are in the interface specification, and those of PF-8 to PF-12 in the slice notes as well.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PF-1
     - Host 0 streams with prefetching on, and slice 3's router prefetch register holds its prefetch of X while hosts 1 to 15 keep slice 3's demand queue busy in every cycle. When host 0 is removed, the register still holds a request of host 0, so the removal drain never ends while the load lasts, or the prefetch enters after the walk under a host that is gone. A port head aimed at a saturated slice also blocks every later prefetch of its host.
     - high
     - A prefetch is dropped after 16 cycles at the port's queue head, in the router's prefetch register or at P0. The router drops its entry when the host is fenced or disabled, when its prefetch enable is off, or when its class is throttled. The removal drain waits for demand requests only.
     - top-level test ``prefetch_removal_saturated``, written: removal of a streaming host with every slice saturated by other hosts, with the drain's end and the port and router drop counters checked
   * - PF-2
     - Class 0 (host 0 alone) runs at rate 1 and burst 0. Just before its throttle rises, seven router registers hold prefetches of host 0. They enter in later idle cycles, each charging up to two lines, and push the count back each time it nears zero. The held demand request waits about 14K cycles past the stated bound, and the class moves 14 lines past its window bound.
     - medium
     - The router drops the prefetches of a throttled class, using the regulator's throttle, which shows a charge a cycle before the ports gate demand. Only prefetches already past the port when a charge leaves its slice can then enter a slice, and the bounds hold with a prefetch counted as a request of its class from its push into the port's queue.
     - top-level tests ``bw_accuracy_prefetch`` and ``wp3_wait_bound_prefetch``, the regulation tests run again with prefetching on for every host
   * - PF-3
     - Slice s takes prefetch P (set 40) in an idle cycle, and demand request D (a hit, or a CleanEvict to set 900) is queued behind it. P0 cannot issue P for three cycles (a set conflict, or no victim buffer entry), so D's hit takes 15 cycles, or the CleanEvict waits as long as P.
     - low
     - A prefetch's first pass issues from its own slot at P0, only in a cycle in which no other source offers an operation, and it is dropped after 16 cycles there. A demand request never waits behind a prefetch in issue order.
     - top-level test ``prefetch_hit_latency``: hit latency with a stream beside it on the same slice. The tag issue checker asserts that a prefetch issues only in a cycle in which no continuation, maintenance operation or new request is offered (``a_prefetch_idle_cycle``)
   * - PF-4
     - A poisoned dirty line is evicted to memory with its poison in ``wuser``. Host B loops over its region with prefetching on, and on every loop the prefetch of X reads the stored poison, installs nothing and logs a memory read error on sound memory. A line held in the failed-write table would likewise gain a read error record on every loop.
     - low
     - Stored poison and a failed line are outcome drops and are not logged. Only an ``rresp`` error on a prefetch read is logged, once, as a memory read error with the prefetch flag (bit 12 of the info word) set.
     - top-level test ``prefetch_poison``, written: prefetches over stored poison, over a failed address and into an injected ``rresp`` error, with the error log and the prefetch counters checked
   * - PF-5
     - A prefetch meets an injected double-bit directory state error, and a checker that a prefetch never changes a directory entry fires on a correct design if the prefetch recovers the entry. An injected SLVERR lands on a prefetch instead of the demand request, the demand request then reads good data, and a model that predicted poison fails.
     - low
     - A prefetch leaves a lost directory state as stored and logs nothing, so the next request recovers it, and the checker exempts only the ECC correction that any first pass writes. The harness tells the model which AXI read served each demand read.
     - top-level test ``random_prefetch``, random traffic with strided streams, read errors injected into prefetch reads and prefetching on for every host, and the random suite with prefetching on its odd seeds (see the known issues for their results)
   * - PF-6
     - Small build, prefetching on for host 0. Host 0 reads X - 3, X - 2 and X - 1, and the third read asks for X. Hosts 0 and 1 then send ReadOwn X, timed so that A, the first of them, reaches P0 of X's slice one cycle after the prefetch of X issues there. The prefetch is ordered first, and A is held three cycles at P0 and then chains behind it. The prefetch's read leaves one cycle before A's own would have, but A now waits for the fill to be written into the data array, for the prefetch to complete, and for a whole hit pass and send, at least 11 cycles from the fill to beat 1 at host A, where its own miss takes 3 through the fill bypass. B completes about 88 cycles after its acceptance, against 80. The design notes' budget says a ReadOwn never waits for a prefetch, and every demand read that finds its prefetch still in flight pays the same cycles.
     - medium
     - A demand request that joins behind a prefetch whose fill has not arrived takes over its miss. Its first pass runs at once, finds the line in the prefetch's pending way, takes the way as its own allocation in the state its opcode writes (counted useful), issues no read, and waits for the prefetch's fill, which the memory request unit hands to the demand tracker's line buffer entry for the fill bypass. The prefetch then completes with its fill (counted filled). The race row of the interface specification and the ownership budget change with the RTL.
     - top-level test ``prefetch_ownership_chain``, written: the case above with the gap from the third read to the two ReadOwns swept over 0 to 20 cycles, each run checked against 80 cycles
   * - PF-7
     - Small build, prefetching on for host 0. Y = X ^ 0x801 lies in X's slice and directory set. Host 0 reads Y - 3, Y - 2 and Y - 1, and the prefetch of Y issues from the P0 slot in cycle c, in which nothing else offers. A, the first ReadOwn of X, reaches P0 in cycle c + 1 and is held by the set conflict until the prefetch leaves P3, so its decision comes three cycles late and B completes at 81 of 80. B's successor pass meets the same hold: B becomes the continuation candidate in the cycle A's CompAck arrives, in which no source offers, so a prefetch issued in that cycle holds B three more cycles, 84 in all. The design notes claim no cycle on this path.
     - medium
     - A demand operation is never held at P0 by a prefetch pass. A continuation or new request whose set or bank check fails only on prefetch passes in P1 to P3 issues, and those passes are killed. They write nothing at P4, return their reservations, are masked from the tail compare of later passes and free their trackers with an order drop. A new request likewise skips the new-request stage when only prefetch passes are in P1 to P3. The race row that allows a three-cycle hold changes with the RTL.
     - top-level test ``prefetch_ownership_conflict``, written: the case above with the prefetch timed against A's first pass and against B's successor pass, and the tag issue checker's assertions that no continuation, maintenance operation or new request waits at P0 on a prefetch pass and that the prefetch passes it meets are killed (``a_cont_not_held_by_prefetch``, ``a_maint_not_held_by_prefetch``, ``a_new_not_held_by_prefetch``, ``a_kill_cont``, ``a_kill_maint``)
   * - PF-8
     - Software invalidates lines 0x103 to 0x1FF, and no host sends a request to them. During the command host 0 reads 0x100, 0x101 and 0x102, outside the range, and its stream asks for 0x103 to 0x106. The prefetches reach their slices after the drain that follows the directory walk, and the cache walk has already scanned their sets, so the four lines are PREFETCHED when the command ends. The exact outcome of invalidate range, no line of the range cached, fails. The race row said as much without making it an exception to that outcome.
     - medium
     - A prefetch that reaches P3 while an invalidate range command is busy is dropped there, whatever its line. One that passed P3 earlier is busy at the drain before the cache walk or has already filled, so the walk finds its line and drops it. Fixed in the interface specification (Prefetch in the slice, Races) and the slice notes.
     - top-level test ``prefetch_invalidate_range``, written: a stream beside the range during an invalidate range command, with the cache checked against the exact outcome
   * - PF-9
     - Line X has a shared entry (host 1) and no cache copy, and host 0's prefetch of X is ordered and waits for memory. Every demand first pass records the way of its line's entry, but the prefetch recorded none. A ReadShared of Y, which hits the cache and needs a directory way in X's full set, picks X's entry as victim, its eviction tracker chains behind the prefetch, and the read of Y waits for an unrelated line's memory read before its back-invalidation starts.
     - low
     - The prefetch records the way of its line's entry when the lookup finds one, as any first pass does with the record the directory already forms, so victim choice passes over the way while the prefetch heads the chain, and a waiter inherits it. Fixed in the slice notes.
     - top-level test ``prefetch_directory_victim``, written: the case above, with the latency of the read of Y measured at the host port
   * - PF-10
     - Host 1 sends a WriteBack for a PREFETCHED line that it does not own. The first pass counts the hit useful and sends WbCancel, but in the RTL that pass writes no cache row, so the line stays PREFETCHED and a later ReadShared counts it again. A WriteNoSnoop's first pass writes no row either, and when another line's miss evicts the line before its merge pass, the line counts as useful and unused. A first pass that replays for a tag correction in another way would count once more. The slice notes said the CLEAN write rides on the hit's RRPV write, which these passes do not make.
     - low
     - The first pass of a WriteNoSnoop and of a cancelled WriteBack that hits a PREFETCHED way writes the row with that way CLEAN and every RRPV as read. P0 already holds the bank of every pass in P3, so this needs no new hold. An ECC replay writes only its corrected entry and counts nothing. Fixed in the interface specification and the slice notes.
     - top-level test ``prefetch_counters``, written: every request kind hits a PREFETCHED line, with and without a tag error injected in another way of the set, and the counter identities are checked after each
   * - PF-11
     - A PREFETCHED line whose tag state takes a double-bit error is written back and dropped by the next pass of its set, and counts as neither useful nor unused. ``PF_FILLED`` is then one more than ``PF_USEFUL`` + ``PF_UNUSED`` + the lines still PREFETCHED, but the identity subtracted the lost line, so a check written from it fails by two.
     - low
     - The identity adds every PREFETCHED line lost to an uncorrectable tag. Fixed in the interface specification.
     - top-level test ``prefetch_counters``, with a tag state error injected in a PREFETCHED way
   * - PF-12
     - Host 0's queue head is offered with class 2. Class 2's throttle rises for a cycle and falls, and meanwhile host 0 moves to class 5. One reading keeps class 2 while the head remains, another takes class 5 at the next offer. The offer was also gated by the host's current class while it carried the held one, so a head could be offered under an open throttle while charged to a throttled class, which Classes rules out for demand. Whether an illegal oldest demand request also holds the prefetch head was not said.
     - low
     - An offer stands in consecutive cycles only and is gated by the throttle of the class it carries. Its first cycle takes the host's current class under the demand rule (n + 2 after a class write), and the next offer after a gap takes it anew. The illegal-request hold does not apply to the prefetch head. Fixed in the interface specification (Prefetch queue).
     - top-level test ``prefetch_class_change``, written: class writes and throttle edges at every cycle offset against a standing offer, with the class of the router's entry checked
   * - PF-13
     - Each stream entry keeps a confidence from 0 to 3 that no step reads, because candidates depend only on d matching the stride. One engineer gates candidates on it, another builds it as written and carries two bits per entry that are never read.
     - low
     - Remove the field from the entry and from step 3 of Training, which leaves 71 bits an entry. Applied in the interface specification, the design notes and the detector
     - unit test of the detector (``prefetcher``) against a model of the steps of Training
