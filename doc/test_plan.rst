Test plan
=========

The block is verified at two levels. Unit testbenches cover the common blocks and the units whose corner cases are hard to reach from the ports, each against an independent model in the testbench. The top-level C++ testbench drives ``dmsc_top`` with randomized host-cache models and AXI memory models, and checks every read against a transaction-level reference model written from the interface specification. Bound SystemVerilog checkers run in every test.

``make test`` runs all of it. A test named in ``dv/known_issues.txt`` still runs and reports, but does not fail the target.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - test
     - unit
     - what it checks
   * - ``common``
     - FIFO, arbiter, priority encoder, one-hot encoder, SECDED, RAM wrappers, skid, credit counters
     - data order, fairness, every single and double bit flip, RAM contents, credit counts, reset in traffic, and no credit pulse in a reset that rises with one due
   * - ``datapath/data_array`` and variants
     - data array
     - contents, SECDED correction and detection, bank write queue order and completion, fixed read latency, and a way count that is not a power of two
   * - ``datapath/snoop_engine`` and variants
     - snoop engine
     - every snoop sent once, per-host order, offers held until taken, one-cycle broadcast, event counts
   * - ``datapath/mem_req`` and variants
     - memory request unit
     - read after write per line, one write per line, failed-write poison and overflow, release, out-of-order memory, whole-line host writes that clear the table (a failure of a write handed over before such a write must not poison the line again, and one that reaches the table in the same cycle is dropped), the hit lookup once a line's entry has settled, the overflow flag at the unit's output, the prefetch bit of every read (through the side list of blocked reads too), and read handovers, at random and in three directed cases: before the read returns, in the cycle its fill is first offered and taken, and in the third cycle of an offer held off for four cycles. Every fill's target is checked in every cycle it is offered, and the random runs must hand over a read at memory, in the fill stage, in the output stage, behind another fill there and in the cycle its fill is taken
   * - ``directory`` and variants
     - directory decision
     - next entry, snoop targets, the record a head keeps until it completes, and victim choice in every entry state against a model of the documented rules
   * - ``slice``, ``slice/wide``, ``slice/manyslice``, ``slice/oddways``
     - whole slice
     - every flow, chains and the completion handoff, set-packed random traffic with late snoops and acknowledgements, error injection into the tag, directory and data RAMs with the logged syndrome of corrected tags and a second read after each data error, data and tag errors reported in one cycle and CompAcks that no tracker expects beside a data error (every one counted), two failing entries in one set (way and syndrome of each record), a flush of a dirty line with a corrected word, and a second upset of a word before its rewrite on a dirty and on a clean line, the full directory set, the overflow probe, random traffic under drawn class way masks with every memory line charged, a WriteBack and a CleanEvict that meet a broadcast entry (see Coverage), and in four states no unknown in the tracker entries' host, chain link, record way and live mask or the send admission after reset, nor in the pipeline's record way and live mask or the bank write queue head while valid. ``slice/oddways`` has 12 cache ways and 6 directory ways
   * - ``slice/directed``, ``slice/directed/small``, ``slice/directed/oddways``
     - whole slice
     - first, a CompAck and a snoop data beat that no idle tracker expects, and then a SnpResp beside them, with the beat up to three cycles ahead. Each message must be counted once by the protocol reports, and some run must carry two and then three of them in one report. Then the owner-to-reader handoff on the one-pointer build: SnpInv to the dirty owner, no broadcast, the dirty data in the cache and at the reader, an entry that names the reader alone, and a third reader served from the cache. Then broadcast victims with and without a recorded broadcast way, and the deferred eviction's preference of an exclusive way over a broadcast one when every way is recorded. Last, a WriteBack granted on a hit in a full cache set, whose data is held back while misses take the set's other ways, must land in its own way and read back. Then the way partitioning cases of the slice chapter: an empty mask, a dirty line that no way can take, one allowed way, disjoint masks and a directory eviction's data under the evicting class, each with its charges. Then a WriteNoSnoop of half a line that misses and fails at memory, reads of the line that must be poisoned, a WriteNoSnoop of the other half by another host that hits the cache, after which every word must still read poisoned, and a WriteNoSnoop of the whole line by that host, after which the line must read as that write with no poison. After it, one whole-line write around the cache more than the failed-write table holds fails, and a prefetch of another uncached line must then be dropped at P3 with no memory read. Then lines whose half-line write failed are taken by ReadOwn, written in full and given back into the cache: as snoop data to a ReadShared (SnpData, or SnpInv on the one-pointer build) and to a ReadOwn (SnpInv), to a directory eviction's back-invalidation, to a flush walk, and by a WriteBack that the feed writes or that waits for a pending way and is written by an update pass. The next read must return the owner's data with no poison. Given back around the cache under an empty mask, the line must read clean after its memory write succeeds and poisoned when that write fails. ``slice/directed/small`` runs them with a sharer vector, where the victim cases do not apply, and ``slice/directed/oddways`` with 12 cache ways and 6 directory ways
   * - ``slice/directed/removal``, ``slice/directed/removal_oddways``
     - whole slice
     - a remove-host walk whose scan marks a line the host shares and a line it owns in the last directory way of the same set, while every maintenance tracker waits behind an open reader of a line scanned earlier. A read of a new line of the set then evicts the shared line's entry before its action pass. No entry may name the host after the walk, the set's other entries must be unchanged, and the owned line must read poisoned and zero. Then the last host owns a line dirty and its port answers the SnpData of another host's ReadShared as removed. The reader must get every word poisoned and zero, and the read must count as poisoned. Every run checks that the poisoned-read count equals the reads taken with a poisoned word. ``slice/directed/removal`` runs on the small build with 8 directory ways and ``slice/directed/removal_oddways`` with 6
   * - ``slice/busy_set``, ``slice/busy_set/oddways``
     - whole slice
     - two hosts keep up to 24 reads outstanding each on 24 lines of one cache set and one directory set. They send ReadShared and ReadOwn at most once per line at a time and ReadOnce alongside, keep every line they get and answer snoops at once, while memory answers 200 cycles after each address handshake. The traffic runs in four rounds of 12,000 cycles, each with its own random stream. Every read is checked, a read must be answered at least every 5,000 cycles, and the eviction trackers that hold a way for a deferred eviction must reach ``EVICT_TRACKERS`` - 1 and never ``EVICT_TRACKERS``. ``slice/busy_set`` runs on the small build with 8 eviction trackers and ``slice/busy_set/oddways`` with 4 eviction trackers and 6 directory ways
   * - ``slice/prefetch``, ``slice/prefetch/wide``, ``slice/prefetch/oddways``, ``slice/prefetch/manyslice``
     - whole slice
     - prefetches on the request input as the router sends them, beside demand: the fill, a hit on a PREFETCHED line by every request kind, each P3 drop that the bench can reach, poisoned fills, P2 drops, the takeover of an outstanding prefetch by each read kind, a hit beside a prefetch of its set at gaps of 1 to 8 cycles, the P0 age drop, the tracker budget, unused evictions, random traffic with prefetches under fixed class masks and hit latency beside a stream of prefetches, with the accounting identities after each phase (see the slice notes, Unit test)
   * - ``host``
     - host port, router, crossbars
     - credits after initialization, egress credit spending, snoop path independence, slice hash against its definition and its spread over streams, fairness, beat order, each slice offered its oldest request with no request waiting on another slice, per-slice order through the router's two-entry queues and the hosts they hold, line data one cycle after its crossbar handshake (noise in every other cycle), and a host response at the slices one cycle after it is sent, with one response taken per cycle for at least 100 cycles in a row where the port has three or more response credits, the port's class taken with the first offer and carried through the router, no new offer under the throttle, and offers held with their payload and class until taken while the throttle rises under them or the host's class changes. In the first cycle of each reset in traffic the host sends on every channel where it still holds a credit, and the port must take nothing and return no credit in any cycle of the reset. Last, the port is fenced while its host holds 32 egress credits per channel, with a snoop taken in the cycle the fence rises, which must still leave and be answered by the port. Ten cycles after the fence falls the next host returns one credit per channel, and the port must then send exactly one snoop, one response and beat 0 of a line while the slices offer more. Every report's count is summed, and after each drain the sum must equal the errors the host caused. Then, on the three-slice port, the host sends a response with opcode 2 or 3 and a data beat for the absent slice together in each of 1, 2 and 6 cycles in a row, and every error must be reported, two in each report. Last, an illegal request heads a full request window while its Error response waits for an egress credit, and for six cycles the host sends a response error, a data error and, while it holds no request credit, a request. The credit that releases the illegal request gives one cycle with an error on every channel, which must be one report of 4 errors with cause 1 and the request's address, and every error of the six cycles must be reported. The request checker's send-with-credit assertion is turned off for those cycles
   * - ``mem/*``
     - AXI master, memory crossbars
     - ID reuse, out-of-order returns, error responses, write data before or after its address, port hash, and the prefetch flag of each read through the read crossbar and with its read error report. Before each reset in traffic the memory takes no address or beat for 300 cycles, so the reset finds a read address, a write address and write data waiting, and ``ARVALID``, ``AWVALID`` and ``WVALID`` must be low in every cycle of it
   * - ``maint``
     - maintenance engine and walkers
     - command phases and their order (directory walk, drain, cache walk, drain), every set scanned once per walk plus a second scan after an error, one action per wanted way on a maintenance tracker, drains against a snapshot of busy trackers and writes, the removal fence waits, background scrubs with commands held behind them, and write errors in ``MAINT_STATUS``, against a model of the slices at three sizes
   * - ``regs``
     - registers
     - every register against a model, counters, error log, interrupts, and a directed cycle with errors on every channel of one slice and another slice at once. The class registers run at 16, 4, 16, 1 and 3 classes, with their reset values, every class value from ``CLASSES`` to 15 written into every host field, byte lanes, rates of 0 and above 1,024, classes the build does not have, the line counts through their shadows and the clear that goes to the regulator
   * - ``regulator``
     - bandwidth regulator
     - the throttle, the token count and the line count of every class in every cycle against a model written from the interface specification's Token count rules, at 1 class and 1 slice, 4 and 2, 16 and 8, and 16 and 16. Random charges on every class field value, rate and burst changes, enables, disables, clears and resets in traffic, every class driven to its debt floor, and every class enabled by a write that changes its burst, with and without charges in that cycle, which must start from the new burst. In windows of fixed limits each class is a source held by its throttle that still sends now and then while throttled, and over each window a class may move at most ``RATE`` x W / 1,024 + ``BURST`` lines, plus the lines sent while throttled and two cycles of charges from every slice
   * - ``error_log``
     - error log
     - counts, both records, the overflow flag and every interrupt cause in every cycle against a model written from the register description, at 16 slices, 16 memory ports and 64 hosts, at 8, 8 and 16, at 2, 2 and 4, and at 1, 1 and 2. Each size runs random mixtures of slice, memory port, host and register interface errors, from 1% of the sources in a cycle to all of them, with clears and a reset, then every source in one cycle in each class with a clear from zero to four cycles later, and a second uncorrectable report in the cycle before a clear, alone and together with the first, whose overflow cause must still rise. Host reports carry 1 to 4 errors, and now and then any value of the count field. A read error of a prefetch must set bit 12 of the info word, and a write error with the flag high must not. Then every host reports 1 to 4 errors in one cycle beside a slice protocol report of 3, and ``ERR_COUNT_OTHER`` must grow by every one of them, with the last host's cause and number in the last record. At the largest size every source then reports for about 17 million cycles, which carries ``ERR_COUNT_OTHER`` past its limit, and the count must hold at 0xFFFFFFFF and clear. The test took about 28 processor seconds in ``make test-one TEST=error_log``, most of it in that run

Slice hash spread
-----------------

The ``host`` unit test checks the slice hash for every slice count from 1 to 16. For each count it reads streams of 1024 lines per slice from a random start, one sequential and the others at strides of 2, 4, 8, 64 and 8192 lines, and every slice must take its share of each stream within a tolerance:

* 1% of the share for a power-of-two count, where the XOR fold gives each slice its exact share of every aligned run;
* 8% of the share for any other count, where the 256-entry residue table alone leaves up to 18 of 256 folds to one slice where 17.07 is the share (5.5% with 15 slices).

Top-level tests
---------------

Each top-level test runs on the small, large and corner builds (64 hosts with one pointer, full map, one slice, sixteen slices), with a fixed seed and random initial state.

* Flows: ``read_shared``, ``read_own``, ``read_once``, ``read_once_by_owner``, ``write_no_snoop``, ``write_back``, ``write_back_cancel``, ``clean_evict``, ``snoop_inv``, ``snoop_data``, ``comp_ack``, ``illegal_opcode``.
* Review findings: ``dr1_dirty_owner_drop``, ``dr2_sharer_write``, ``dr2_owner_write``, ``dr3_evict_then_write_around``, ``dr5_same_line_ack_sweep``, ``dr6_bresp_poison``, ``dr13_miss_bandwidth``.
* Errors and registers: ``read_error_poison``, ``registers``, ``reset_idle``. On the small build ``fault_inject_smoke`` also flips data, tag and directory bits in the RAM models and checks the correction, refetch or poison and the log record of each. ``full_write_clears_failed``, on the small build, has memory answer a half-line WriteNoSnoop written around the cache with SLVERR, and two hosts must then read the line with every word poisoned. A full-line write must end the poisoning: a WriteNoSnoop with every byte that hits the line cached by one of those reads, and in a second round a WriteBack of the line after its owner wrote it whole. Neither may write memory, and the next ReadOnce must return the written data with no poison. ``snoop_data_clears_failed``, on the small and 64-host builds, starts from the same failed line, which a host then owns, writes whole and gives back as snoop data for a ReadShared (SnpData, or SnpInv with one pointer) or a ReadOwn, to a directory eviction or to a flush range. Every later read must return the owner's data unpoisoned, one ordered behind the flush's snoop included, and only the flush may write the line to memory (``+variant=N`` runs one variant).
* Random: ``random_mix``, ``random_hot`` and ``random_reset``, with backpressure on every channel, late snoop answers and reset in mid-traffic.
* Corner cases: ``dir_evict_writeback_race``, ``broadcast_then_silent_drop`` (only where the pointers are fewer than the hosts), ``dirty_double_bit_read``, ``dirty_single_bit_read``, ``tag_bit_errors``, ``trackers_full_writebacks`` and ``first_cycle_after_reset``.
* Directory set under load: ``busy_set_deadlock``, on the small build, takes 24 lines of one cache set and one directory set of slice 0, and memory answers every read and write 200 cycles after its address. Hosts 0 and 1 then keep up to 24 ReadShared, ReadOwn and ReadOnce each outstanding, one per line wherever the host may send one, keep every line they get and answer snoops at once, until each has sent 400. Every directory way is then held by an active request most of the time. Three more rounds have four hosts keep 8 requests each of every kind, with stores and evictions, on the same lines, 120 per host. Every request must complete, and the run fails when none completes for 10,000 cycles.
* Targets: ``hit_latency``, ``ownership_contention``, ``bandwidth``, ``zero_broadcast``, ``broadcast_counter``. On the large build ``sequential_read`` reads a run of 32768 consecutive cached lines, every host taking the next line in turn, and must reach the 70% of host-port bandwidth that ``bandwidth`` must reach with random lines.
* Maintenance, on every build:

  * ``flush_range`` flushes lines in every host and cache state, then checks that memory holds the last write of each line, that no host keeps a line in UC or UD, and that a second flush writes nothing. It also starts a flush while a directory eviction's dirty data is still on its way, and meets a memory write error that ``MAINT_STATUS`` and the error log must report.
  * ``invalidate_range`` checks the exact outcome with no other traffic (no copy left, memory current, a miss on every later read, no hit or miss counted, one eviction per cached line). It then runs an invalidate under heavy traffic into full directory sets and checks that it ends within a bound derived in the test from the set counts.
  * ``host_removal`` stops a host that holds dirty and clean unique lines, owes snoop responses as owner and as sharer, owes a CompAck, has promised snoop data, holds granted writes without data, has a WriteNoSnoop waiting in the slice and owes the SnpInv of a directory eviction of a line it owns, while other hosts have requests chained on those lines and send more in every cycle around the fence. A second directory set is held by the host's ReadOwns of lines it already owns, whose CompAcks come late, so a read of another line of that set defers its eviction. The deferred eviction must snoop the host only after the CompAck ahead of it, from its own pass, and its SnpInv is still unanswered at the fence. The host's last ReadShared and ReadOwn leave it just before the fence, and their data must never reach it, also after it is enabled again. That ReadOwn may be decided on either side of the fence, so its line may read poisoned or unchanged, and the first read settles which. Owned lines, the one whose ReadOwn owes its CompAck included, must read poisoned, the others their last write, and every request of the other hosts must complete. The host is then enabled again and runs traffic.
  * ``scrub`` injects single and double bit errors into directory entries and checks the correction, the snoops, the counts, the interrupts and the error records, down to the directory set and way of each entry, on command and by the interval. A host lets its clean copy go before the scrub that drops an entry with a double-bit tag error, because that drop leaves the copy named nowhere.
  * ``random_maint`` mixes flush, invalidate, scrub and release commands into random traffic and checks, at the end of each range command, memory against the values each line held since the command, and every host copy against its grant time.
  * ``random_removal`` removes a random host two or three times under random traffic and enables it again after each removal. The leaving host keeps sending reads and WriteBacks, drops lines silently, and often stops answering snoops, data and CompAcks some cycles before the fence. Its CleanEvicts, WriteNoSnoops and ReadOwns are let settle first, because their outcome depends on where the fence finds them. A host that stops answering first takes one more line by ReadOwn and keeps its CompAck, and the last leaving host always does so if no removal has met such a ReadOwn yet. Lines the host owned, including those it dropped silently in UC and is still named owner of and those whose CompAck it still owes, must read poisoned, and every other line its last write.
  * ``maint_refused``, on the small build, writes an invalidate while a flush is busy, then the unused opcodes 0, 6 and 7 with the engine idle. Each must change nothing and leave ``MAINT_STATUS`` showing done alone, and each must be counted as an other error with a first and last record of the register interface (type 10, set 0xFFFF) and only the protocol interrupt. The flush must end as usual and a later invalidate must run.
  * ``maint_reset`` resets the block part way through a walk and checks that a request sent in the cycle after the first credit pulse completes, that the maintenance registers read their reset values, and that the next command runs.
  * ``removal_owed_compack``, on the small, wide and full-map builds, removes a host that owes the CompAck of four ReadOwns, whose data came from another owner, from memory and from the cache, two of them written by the host and one with another host's ReadShared chained behind it, and of one ReadShared. Every line of the ReadOwns must read poisoned, the chained read included, and its entry must name no host but the chained reader. The ReadShared's line must keep its last write. The host is then enabled again and writes a poisoned line whole.
  * ``removal_deferred_eviction``, on the same builds, makes the host the named owner of every line of one directory set, which it has dropped silently, and has it hold every way with a ReadShared whose CompAck it never sends. A read of one more line of the set must wait, because its directory eviction is deferred into the chain of a recorded way. The host is removed while the eviction waits, and in a second round the read arrives just after the remove command. The owned lines must read poisoned, the new line must get an entry that names its reader, and every request must complete.
  * ``removal_lost_entry``, on the same builds, holds another host's ReadOwn of a line open by its late CompAck while the removed host's ReadShared of the line waits behind it, and flips both bits of the state code of the line's directory entry. The host is removed while the ReadOwn is open, so the ReadShared's first pass comes after the fence and finds the entry's state lost. Every enabled host must get exactly one SnpInv for the line, the error must be counted once and logged as type 5 with the line, directory set and way, and the removal must end within the bound of the other removal tests. The entry must then name no host, and the owner's written data must read back unpoisoned.
  * ``removal_poison_zero``, on the small build, has host 3 (the last host of a smaller build) write a line it owns, and host 0's ReadShared of the line sends it SnpData. The owner never answers, and in a second round it answers that data follows and never sends the data. After the owner is removed the read must complete with every word poisoned and zero, and ``POISONED_READS`` must count it. A ReadOnce by host 1 must then find the same and be counted too.

* Error log, on the small, wide and full-map builds:

  * ``errors_same_cycle`` plants two faults in the RAM models and sends the two requests or messages that find them from two hosts. The pairs are a data error with a tag or directory error in one slice, a pipeline error with a CompAck that no tracker expects (a slice protocol error), and errors in two slices. Every run of a pair starts from a reset, caches the same two lines in the same way and sends its first trigger at the same cycle after the reset, so two runs of a pair differ only in what they plant and which interrupt they enable. Each fault is first run alone, and the cycle in which ``irq`` rises with its ``IRQ_STATUS`` bit enabled gives its latency from trigger to log. The test measures these latencies rather than assuming them. The pair then runs at the offset where the two latencies meet and at two offsets on either side, each offset twice, once with each fault's bit enabled. If none of them meets, offsets further out are tried one at a time, up to eight on either side, because two passes of one slice can delay each other. Where both faults are uncorrectable the second run enables the log overflow bit instead, which rises with the second report. An offset where ``irq`` rises in the same cycle in both runs is one where the two reports met in one cycle. Every error must be counted once, the first and last records must be the two errors, and two uncorrectable errors must set the log overflow bit. Where the reports met, the records must follow the order of one cycle (slices in index order, then data, tag or directory, and protocol errors), and every pair must meet at one offset at least. A tag and a data error of one line, found by one pass, are checked first.
  * ``overflow_before_clear`` plants a double-bit error in a clean line and a double-bit error in the tag state of another line of one slice. The first is found and logged, and the second is then found while a write that clears the log goes out on the register port, from four cycles before the second trigger to four cycles after the measured latency of its overflow interrupt. Every run starts from a reset, so the runs differ only in when the clear lands. A run whose clear dropped the second error from the count must have the log overflow bit set, and a run that kept it must not, and the clears must fall on both sides of the report. The first run that drops the error is the one whose clear came in the cycle after the report arrived.
  * ``error_record_entry`` plants single-bit errors in two entries that one pass reads: two tags, two directory entries, the address code of one way with the state or payload code of another, and a tag with a directory entry. Both records must name the set, way and syndrome of one entry and the line that was read, and after both lines have been read each error must have been counted once.
  * ``flush_corrected_word`` flushes a dirty line with a single-bit error in one word, and another with a double-bit error. Memory must hold the corrected word or the poisoned one, the stored word must be corrected or poisoned, and the error must be counted once, also after two more reads.
  * ``rewrite_second_upset`` flips a second bit of a dirty word, whose first flipped bit a ReadOnce finds, 1 to 30 cycles after the ReadOnce is sent. A word left poisoned must have been logged as type 7, and every upset must be counted once by the end of the next read. The sweep must reach a case where the read corrected the word and its write back met the second flip.
  * ``rewrite_clean_double`` caches a clean line with a single-bit error in one word and flips two bits of another word 1 to 30 cycles after a ReadOnce of the line is sent. Where the write back meets the double-bit error, it must log a type 6 record with the line's address, slice, cache set and way and the syndrome of that word, count it once and drop the line. A line still cached is then evicted by reads of other lines of its cache set, and neither the eviction nor the next read of the line may change the counts. That read must miss, return memory's data with no poisoned read counted, and leave memory unchanged. The sweep must reach a case where the read corrected the first word and the write back met the flip.

  Stored words are read back from the RAM models and decoded with the SECDED code that the register specification gives.
* Slice interleave, on the small, wide, full-map and sixteen-slice builds: ``slice_spread`` has one host take every line of a sequential stream and of streams with strides of 2, 64 and 8192 lines, and another host read them. The slice of each line is taken from the home ID of the snoop and must be the one that the testbench computes from the address hash of the interface specification. Every stream must reach every slice, and an aligned sequential stream must give each slice the same number of lines when the slice count is a power of two.
* Reset, protocol errors, maintenance status and removal credits, on the small build:

  * ``reset_first_cycle_accept`` runs traffic on every host, stops memory so that a read address, a write address and write data wait on the ports, and raises ``rst``. In the cycle in which ``rst`` rises, before the edge that samples it, every host that still holds an ingress credit sends a request, a CompAck and a snoop data beat on the channels it holds credits for. The harness checks that cycle of a reset in mid-run as well, with the assertions on. No message may be taken, no credit pulse may leave and no ``m_axi_arvalid``, ``awvalid`` or ``wvalid`` may be high in any cycle while ``rst`` is high. After the reset nothing may be logged, an APB read in the first cycle must return the ID, a request sent in the cycle after the first credit must complete, and traffic must run again.
  * ``protocol_errors_same_cycle`` has host 0 send, in one cycle and with slice 0 idle, a CompAck to tracker 0 and a snoop data beat to tracker 1 of slice 0. A second run adds a SnpResp from host 1 to tracker 2 in the same cycle. ``ERR_COUNT_OTHER`` must grow by 2 and then by 3, and both records must hold a protocol error of slice 0.
  * ``host_errors_same_cause`` has a host send, in each of 1, 2, 6 and 32 consecutive cycles, a response with opcode 2 or 3 and a snoop data beat whose home ID names an absent slice, then repeats each run from the lowest and highest hosts together and, in a second round, with an illegal request beside them in every cycle. ``ERR_COUNT_OTHER`` must grow by exactly the messages sent, the first record must hold a host port protocol error of the lowest sending host, ``IRQ_STATUS`` must show the protocol bit alone, and no memory traffic or later count may follow. It also runs on the 64-host build.
  * ``maint_status_end`` reads ``MAINT_STATUS`` back to back from the write of each command that ends within a walk (flush range, directory scrub, release failed writes, and a flush whose write fails), once from the transfer after the command and once from a cycle later, so that every cycle around the end is read. Every read must show busy or done and never both, and done must carry the write error bit exactly where a write failed.
  * ``removal_reenable_credits`` has the highest host return 32 egress credits per channel, removes it while the home holds them all and sets its ``HOST_ENABLE`` bit again. The host returns one credit per channel ten cycles later, then takes read data, grants and snoops. No assertion may fire, and the host model fails any message sent beyond the credits returned. It also runs on the 64-host build, where the highest host's bit is in ``HOST_ENABLE_HI``.
* Case files in ``dv/tests/cases/``, among them every counterexample of the protocol models.

A ReadOnce carries no acknowledgement, so the next request to its line can be answered before its data arrives. The host model checks it against every value the line takes from the end of the cycle in which the ReadOnce is accepted to the arrival of its last beat, and both beats must come from one of those values. The window is opened per line, so it holds when a host's requests to different lines reach their slices out of order.

Every top-level test checks the directory invariant on every cycle. Each host that a host model may hold a line in must be covered by the line's directory entry or by a busy tracker on the line, unless the entry is in broadcast mode. The view of the directory comes from a bound monitor. A test that moved data fails when the view saw no entry, so the check cannot pass by not running.

The error tests flip bits in the RAM simulation models from the testbench. The expected outcome of each flip is the one in the interface specification, and the model of each line is told of the poison before the read that should return it.

Classes and bandwidth regulation
--------------------------------

These tests cover host classes, way masks and the bandwidth regulator (interface specification, Classes, Way partitioning and Bandwidth regulation). The reference model learns the class fields, masks and limits from the APB writes that complete without an error, with the rules of the Registers section for out-of-range values, strobes and stored rates, and predicts every class register read. Every read of a line is still checked against the reference model.

Charges and token counts are not seen at the ports, so the top-level tests check what is. Where a directed test knows the memory traffic of each of its requests, the model adds the expected lines to each class and ``CLASS_LINES`` must match them exactly. Every class test also checks that the lines charged to all classes add up to the memory reads and writes accepted at the AXI ports since the counters were cleared, because every memory line of a request or an eviction tracker is charged and no other traffic runs. Allocation is seen through the memory reads of each line: a line that must still be cached may not be read again. Regulation is checked against the accuracy and wait bounds of the Bounds subsection, with F taken from the most requests the class had outstanding. The token count itself is checked cycle by cycle only by the regulator's unit test. A test that regulates a class raises the host models' watchdog to the wait bound plus ``HOSTS`` and 2,000 cycles for the miss once the router has taken it, because the specification gives no figure for that part.

Top-level tests
~~~~~~~~~~~~~~~

The directed tests run on the small and 64-host builds, ``wp2_starved_host`` only on the 64-host build, and ``wp5_class_out_of_range`` also on the full-map, one-slice and sixteen-slice builds. ``random_classes`` runs on every build, for 8,000 cycles with four hosts and 3,000 with more. A test that needs more classes than its build has fails rather than passing without its case.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - stimulus and pass condition
   * - ``wp_isolation``
     - One class streams reads through four sets, each new line read twice so that it looks as reused as the other class's lines, and a second class reads a working set of half the ways of each of those sets. The test runs once with full masks and once with disjoint masks, and reports the second class's hit rate in both. With partitioning, every read of the second class after its first pass over the working set must hit
   * - ``wp_empty_mask``
     - A class with an empty mask reads, writes back and writes with WriteNoSnoop, and a host of another class then reads the same lines. Every such read must miss, ``EVICTIONS`` must not grow, every WriteBack's data and every partial WriteNoSnoop must reach memory, and the empty class must still hit on a line the other class cached. ``CLASS_LINES`` must match the model for both classes
   * - ``wp_one_way_mask``
     - A class with one way reads four lines of one set in turn while another class keeps lines in the other ways. Only the last of the four may still hit, and the other class's lines must still hit. A dirty line in the one way must be written back when the next miss takes the way, charging two lines
   * - ``wp_all_pending``
     - Every allowed way of a set is held pending by slow fills, with the class's mask not empty, then a read, a WriteBack and a read that snoops a dirty owner arrive for that set. The read must be served from memory without allocating. The WriteBack data and the snooped data must wait, be written into an allowed way once one frees, and be read back by another host as hits. No memory write may be issued for them. The test runs once with full masks, where the outcome must match the release design, and once with a mask of two ways
   * - ``wp_mask_change``
     - Masks are rewritten every few hundred cycles under random traffic, with every read checked and the charges adding up to the memory traffic. The per-pass checker must never fire. Then two classes take disjoint halves of a set, the second class's misses must leave the first class's lines cached, and those lines must still hit after their ways leave the first class's mask
   * - ``wp_class_change``
     - Host class fields are rewritten under random traffic, with limits drawn. A request first offered in cycle n + 2 or later, for a write with its access phase in cycle n, must allocate under the new class's mask and charge the new class's ``CLASS_LINES``, also when it was queued at the port before the write. A request first offered earlier must keep the old class. A queued request held by the old class's throttle must be offered under the new class's throttle from cycle n + 2, and no request of an unregulated class may be held. The offer itself is not seen at the ports, so single misses are then sent from seven cycles before to five cycles after the access phase of a class write, one per trial, and each miss sent in cycle n + 2 or later must be charged to the new class. Once one miss takes the new class, no later one may keep the old. A request held by a class in debt when its host moves to an unregulated class must not be taken by the router before n + 2, and must be taken by n + 6 + ``HOSTS`` + ``SLICES``, seen at the return of its credit
   * - ``bw_accuracy``
     - A class with a steady miss stream runs under several rates and bursts for a long window W. Its ``CLASS_LINES`` growth must stay within R x W / 1,024 + B + F, and the test reports it as a fraction of R x W / 1,024. The longest hold of any request must stay within the wait bound (WP-3). Every ``CLASS_LINES`` read must count exactly the charges that left the slices up to two cycles before its setup phase
   * - ``bw_neighbour``
     - An unregulated class runs a miss stream alone and then beside a throttled class. The test reports both bandwidths and fails if the unregulated class loses more than a tenth
   * - ``bw_all_hits``
     - A class whose working set is cached runs at rate 1 and burst 0, with no other class's dirty lines in the directory sets that its hits evict from, and no injected tag errors. After its first pass over the lines, ``CLASS_LINES`` must not grow and no request may be held. The charges of a hit's directory eviction tracker and of lost tag states are covered by ``random_classes`` and ``bw_lost_state_charge``
   * - ``bw_enable_toggle``
     - Regulation of a throttled class is turned off and on under traffic. After a disable with its access phase in cycle n, the held requests must be offered from cycle n + 3. After an enable the class must start from a full burst, and from the new burst when the same write sets ``ENABLE`` and ``BURST``. ``CLASS_LINES`` must count throughout
   * - ``bw_removal``
     - A host of a throttled class is removed while requests are held at its port. The removal must end within the bound of the other removal tests, the held requests must be dropped, and the host must run under its class again after it is enabled
   * - ``bw_reset``
     - The block is reset in mid-traffic with regulation on. Every class register must read its reset value from the register map, 0 for classes at or above ``CLASSES`` and hosts at or above ``HOSTS``, ``CLASS_LINES`` must read zero, and a request sent in the first cycle allowed after reset must not be held
   * - ``wp1_no_allocate_dirty_snoop``
     - A host holds a line dirty that the cache does not hold. Another host, whose class has an empty mask, reads it with ReadShared, ReadOnce and ReadOwn in turn. A third host then reads the line from memory and must get the dirty data, which must have been written to memory exactly once. The case of a mask whose ways are all pending, where the dirty data must wait for a way and go into the cache, is part of ``wp_all_pending``
   * - ``wp2_starved_host``
     - On the 64-host build, four hosts of one class at a low rate keep their request queues full. Every held request must be taken within the wait bound, and no host may starve
   * - ``wp3_wait_bound``
     - One host at rate 1 and burst 0 sends ten misses in ten cycles, then one more request. Its hold must stay within the wait bound measured from the last charge of the class
   * - ``wp4_evict_disjoint_masks``
     - Two classes with disjoint masks fill a directory set so that directory evictions back-invalidate dirty owners. The dirty data must land in a way of the creating request's class or go to memory, and the lines must be charged to that class
   * - ``wp5_class_out_of_range``
     - Every value from ``CLASSES`` to 15 is written to every host's class field, with other fields of the word written in range in the same access. Out-of-range fields must keep their value, and the others must change
   * - ``random_classes``
     - The random suite with drawn class tables, masks (empty and one-way included) and limits, on every build. Then one host holds a full directory set dirty with none of its lines cached, and a host of another class hits on a cached line of that set, so the hit's eviction tracker back-invalidates a dirty owner. With the hitting class's mask empty the data must be written around and charged as one line to the hitting class. With a full mask it must stay in the cache, where the owner reads it back as a hit, and the hitting class is charged only for a dirty cache victim. The owner's class is never charged. A build of one class runs both hosts in that class
   * - ``bw_lost_state_charge``
     - A class at rate 16 and burst 1 reads nine lines whose tag state codes the testbench has made uncorrectable, three cached clean, three cached dirty, and three cached clean that it reaches through a miss to another line of their cache set. Each such line must be written to memory once, the class that cached it must not be charged, and the reading class must be charged every memory line of its read. Its ``CLASS_LINES`` must stay within the window bound with its lost-state term
   * - ``wp_illegal_head``
     - Both slices of the build have every request tracker waiting on a memory latency of 1,500 cycles, the first slice filled 300 cycles before the second. A host whose class is in debt sends a read for the first slice, an illegal opcode and a read for the second. It then moves to an unregulated class, so both reads are offered and stand, and then to a third class. When the first read is taken the illegal request is oldest, so the second read's offer must be withdrawn and, once the Error response is queued, offered anew under the third class. The first read must be charged to the unregulated class and the second to the third class, the illegal request must get its Error response, every read must complete with checked data, and the host port checker must not fire

Results
~~~~~~~

We ran the class tests with ``make test-one TEST=<build>/<test>`` on seed 1, on this tree merged with the class wiring, slice and regulator of commit 5a310b3. On the small and 64-host builds every class test passes. Before the slice's all-pending wait (commits e18fb73 and 3cd2bcf), ``wp_all_pending`` failed on both builds because a WriteBack with every allowed way pending wrote its data around instead of waiting. The class tests also passed on seeds 2 and 3 of the small build. ``wp5_class_out_of_range``, ``random_classes`` and ``registers`` passed on the one-slice, full-map and sixteen-slice builds. The release figures at reset values are unchanged on all five builds: a read hit takes 12 cycles and the two-host ReadOwn miss 78 of its 80 (``hit_latency`` and ``ownership_contention``). ``random_classes`` has not been run on the large build, whose harness we did not build.

``bw_lost_state_charge`` and ``wp_illegal_head`` were written later, as were the cycle sweep and the held request of ``wp_class_change`` and the hit eviction case of ``random_classes``. We ran them on commit b76e6bb of the integration branch with these tests added, with ``make test-one`` on seed 1 of the small and 64-host builds and on seed 2 of the small build, and ``random_classes`` and ``registers`` on seeds 1 and 2 of the small build, and every run passed. In ``wp_illegal_head`` on seed 1 of the small build the Error response reached the host in cycle 2,137, the first read's data in cycle 3,653 and the second read's in cycle 3,953, and the second read was charged to the third class. Every lost tag state in ``bw_lost_state_charge`` cost the reading class two lines, the write-back and the read of the line from memory, and none was charged to the class that cached it. In the hit eviction case of ``random_classes`` the write-around was charged one line, and the data placed with a full mask caused no memory write and was charged nothing. ``random_classes`` also passed on seed 1 of the one-slice build, where both hosts of the hit eviction case share its one class. The full-map, sixteen-slice and large builds did not run these tests. ``bw_accuracy`` cannot compare each ``CLASS_LINES`` read with the charges, which the ports do not show, so it checks the counts against the memory traffic once the stream has drained.

.. list-table::
   :header-rows: 1

   * - figure
     - test
     - small
     - 64 hosts
   * - hit rate of the kept class, full masks and disjoint masks
     - ``wp_isolation``
     - 0.0% and 100%
     - 0.0% and 100%
   * - lines charged over 5,004 cycles against R x W / 1,024, at R = 96 and B = 16
     - ``bw_accuracy``
     - 1.053
     - 1.053
   * - the same at R = 300 and B = 200
     - ``bw_accuracy``
     - 1.003
     - 1.015
   * - longest wait between completions at R = 96
     - ``bw_accuracy``
     - 215 cycles
     - 215 cycles
   * - hold of the request after ten misses at R = 1 and B = 0
     - ``wp3_wait_bound``
     - 10,230 cycles
     - 10,230 cycles
   * - unregulated misses per 1,024 cycles, alone and beside a throttled class
     - ``bw_neighbour``
     - 273.1 and 271.7
     - 273.1 and 271.7
   * - first credit of a held request after its class is disabled
     - ``bw_enable_toggle``
     - 4 cycles
     - 4 cycles
   * - first cycle, after a class write's access phase, in which a miss sent was charged to the new class
     - ``wp_class_change``
     - 1 cycle
     - 1 cycle
   * - credit of a request held by its class, after the access phase of the write that moves its host
     - ``wp_class_change``
     - 3 cycles
     - 3 cycles
   * - lines charged over 2,776 cycles at R = 16 and B = 1, and the window bound with the lost-state term
     - ``bw_lost_state_charge``
     - 18 of 68
     - 18 of 104
   * - fewest misses of a host, and its longest wait, four hosts of one class at R = 64
     - ``wp2_starved_host``
     - not run
     - 165 and 412 cycles

Unit test and proofs
~~~~~~~~~~~~~~~~~~~~

``dv/unit/regulator`` drives ``dmsc_bandwidth_regulator`` with random charges from every slice, random limits, enables and clears, and compares ``throttle`` and ``class_lines`` with a model written from the Token count subsection in every cycle. It runs at 1, 2, 8 and 16 slices, and reaches a count at the floor, burst 0, rates 1 and 1,024, a limit written in the cycle a charge arrives, and an enable written with a new burst.

``dv/formal/regulator.sby`` proves, for two slices and two classes, that the count stays between the floor and B x 1,024 of the cycle before, that a class is throttled exactly when its count is negative, that the first enabled update after a disabled one or a reset leaves B x 1,024 of that update less the lines it takes, and that reset leaves every count at the reset burst. ``dv/formal/victim_mask.sby`` proves that the cache victim choice never takes a way outside the mask or a pending way, that it finds a way whenever one is allowed, and that aging leaves the RRPVs of ways outside the registered mask unchanged and steps every way inside it, pending or not. The victim choice has no state, so one step is a complete proof. The regulator proof's times are in the table below. The victim mask proof passes at four and five ways (see Formal proofs).

Checkers and cover points
~~~~~~~~~~~~~~~~~~~~~~~~~

A bound checker asserts on every pass that an allocated way is in the requester's class mask as the slice's copy held it at that pass's P2. The host port checker asserts that an offer stays, with its request and class, until the router takes it. It allows exactly two exceptions besides a reset: the port is fenced, or its oldest request is illegal and its Error response has not yet been sent.

.. list-table::
   :header-rows: 1

   * - cover point
     - test
   * - a miss of a class with an empty mask
     - ``wp_empty_mask``
   * - a miss with one allowed way
     - ``wp_one_way_mask``
   * - a miss with every allowed way pending
     - ``wp_all_pending``
   * - an update pass that replays because every allowed way is pending
     - ``wp_all_pending``
   * - a no-allocate flag raised under an empty mask
     - ``wp_empty_mask``
   * - a throttle that rises and falls
     - ``bw_accuracy``
   * - a count at the debt floor
     - ``dv/unit/regulator``
   * - a class change while a pass of the host's request is in flight
     - ``wp_class_change``
   * - a queued request first offered under a class other than the one its host had when it arrived
     - ``wp_class_change``
   * - an offer withdrawn while the oldest request is illegal
     - ``wp_illegal_head``
   * - an enable written with a new burst
     - ``dv/unit/regulator``
   * - a directory eviction tracker created by a hit that charges its class
     - ``random_classes``

Stride prefetcher
-----------------

These tests cover the interface specification's Prefetch part. The unit test, ``random_prefetch`` and the tests that the rows mark as written are written, and the other top-level tests are planned. The written race, limit and error tests have run with the prefetcher's RTL on the small, 64-host, full-map and sixteen-slice builds (seed 1), and the known issues list the runs that fail. The large build has not run them. The reference model needs no prefetch state for data, because a prefetch changes no value that a host can read, so every read is still checked against it and the directory invariant holds unchanged. No check of the harness ties a memory read to a host request, so a prefetch's read passes the memory model's checks like any other read.

The harness models the candidates of every port's detector by taking the training steps on each request that a host sends, in order. The count is exact while the settings change only in a gap in the traffic. A run is drained by clearing every enable bit and waiting 40 cycles for the router registers and the P0 slot. The hosts and memory ports must then stay idle for 64 cycles, because a miss can still be on its way to its port, and the last pass and the counters take a few cycles more. Every queue is then empty, so the modelled candidates must equal ``PF_ISSUED`` + ``PF_DROP_PORT``, and ``PF_ISSUED`` must equal the sum of the router and slice drops and ``PF_FILLED``. ``PF_FILLED`` must be at least ``PF_USEFUL`` + ``PF_UNUSED``, and exceed it by no more than the lines that the cache holds.

Under read-error injection the model must know which AXI read served each demand read. An injected error can land on a prefetch, which installs nothing, so a later demand read gets good data, while a read that took the prefetch over gets the error. The memory model can answer one read with SLVERR or DECERR, and it then returns a marker in place of the line's data, with the line address and a serial number of the read. A poisoned word keeps the data that came with its poison, so a host read whose words all arrive poisoned is tied to the read whose marker it carries. That read must be of the same line, and its R beat must have been taken before the host's first beat. The line is then expected with every word poisoned, and a read without a marker is checked against the model as before. Only reads of lines that nothing writes, accepted while no host has a request to the line outstanding, take an injected error. Such a read can only be a prefetch's, and a host read meets its error only by taking the prefetch over, or later from the line that such a read filled. The harness cannot see from the ports whether a read reached P2 before the fill, so it accepts either outcome for a read sent while the prefetch's read is out, and ``random_prefetch`` reports how many such reads there were and how many were served by an injected read.

On odd seeds ``random_mix``, ``random_hot``, ``random_reset`` and ``random_soak`` turn prefetching on with drawn settings (enable mask, region, degree and distance), write new settings up to twice under traffic without waiting for them, some without byte lane 0, and end with the drained identities. Their traffic and length are unchanged. CI runs seed 1, so it runs them with prefetching on, and even seeds run them with every enable bit clear. The random pool seldom confirms a stream, so these runs mostly check that training, the enables and the clears under traffic change no read.

The stream tests (``prefetch_stream``, ``prefetch_region_end``, ``prefetch_two_streams``, ``prefetch_all_hosts``, ``prefetch_random``, ``prefetch_hit_latency`` and ``ownership_contention_prefetch``) and the two regulation variants are written, and the other tests below are planned. They cover the interface specification's Prefetch part. The reference model needs no prefetch state for data, because a prefetch changes no value that a host can read, so every read is still checked against it and the directory invariant holds unchanged. The model predicts the detector exactly: it runs the training steps on every accepted read, keeps each port's queue with its room and head age, and predicts ``PF_ISSUED`` and ``PF_DROP_PORT`` from the router's takes, which the ports show through a bound monitor. The slice counters are checked against the accounting identities once traffic has drained. Under read-error injection the harness tells the model which AXI read served each demand read, because an injected error can land on a prefetch, which installs nothing, and the chained demand read then gets good data.

Unit test
~~~~~~~~~

``prefetcher`` drives ``dmsc_prefetcher`` alone with random and strided training accesses of every opcode, random readiness at each slice, throttle, enable, fence and region write pulses, and compares every offer, ``issued`` and ``dropped`` with a model written from the interface specification in every cycle. It runs at 1, 4 and 8 streams and at 1, 2, 3 and 16 slices, and covers every region code, degree and distance at their limits, strides of -63, -1, 1, 2, 5 and 63, streams that leave their region, and back-to-back accesses to one region on a miss and on a retrain.

Top-level tests
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - stimulus and pass condition
   * - ``prefetch_stream``
     - One host reads a cold sequential stream of 256 lines (ReadShared, 16 outstanding, degree 4, distance 16, 64 KiB regions), first with prefetching off and then on, each time over new lines. At least 75% of its demand reads must be served with no memory read of their own, and it must complete at least 1.5 times the lines per cycle that it completes with prefetching off. Strides of -1, 2 and 5 lines and a 4 KiB region run the same way and are reported only. On the one-slice build the test enables every host and checks that ``PREFETCH_ENABLE`` reads zero, that no prefetch counter moves and that memory sees only the demand reads
   * - ``prefetch_region_end``
     - One host with two reads outstanding streams over the end of a 4 KiB and of a 64 KiB region with strides of 1, -1 and 5. No line past the region's edge may be read from memory before its own demand read is sent
   * - ``prefetch_two_streams``
     - One host alternates between a stream of stride 1 and one of stride -2 in two regions. Each stream must have lines read from memory ahead of their demand reads
   * - ``prefetch_all_hosts``
     - Sixteen hosts each stream through a region of their own at once (large and 64-host builds). A stream is 128 lines long, or shorter where the sixteen would fill more than half of the cache's ways (32 lines on the 64-host build)
   * - ``prefetch_random``
     - Uniform random reads from every host with prefetching on. Prefetches issued must stay under 1% of demand reads. The large build runs the traffic and the 70% target of ``bandwidth``, and the other builds 2,048 new random lines shared among the hosts, at least 32 for each
   * - ``prefetch_removal_saturated``
     - PF-1. Host 0 streams with prefetching on (degree 4, distance 32) while the other hosts keep every slice's demand queue busy with hits, and host 0 is removed under that load. On the sixteen-slice build the five other hosts can keep only five slices busy, so the load goes to those. The removal must end within 8 x ``DIR_SETS`` + 40,000 cycles, ``PF_ISSUED`` and ``PF_DROP_PORT`` must not move in the 500 cycles after it, and ``PF_DROP_PORT`` and ``PF_DROP_ROUTER`` must both have counted aged or cleared entries. Written
   * - ``prefetch_hit_latency``
     - PF-3. A hit on a slice that also serves a stream of prefetches must take the hit latency of ``hit_latency`` whenever no prefetch pass is in P1 to P3 on its set, and the bound checker must show that no prefetch issued while another source offered to P0. Eight hits of slice 0 are measured alone and then beside a stream from the last host, which stops sending from four cycles before each hit until the hit completes. The hit lines share no cache or directory set with the stream, and every hit beside the stream must take no longer than the slowest one alone
   * - ``prefetch_poison``
     - PF-4. Prefetches over stored poison, behind a WriteBack around the cache whose write fails (and again once the line is in the failed-write table), and into an ``rresp`` error injected on the prefetch's own read. Each must count as an outcome drop and install nothing. Stored poison and the failed line log nothing beyond the write error (type 9). The ``rresp`` error is logged once, as type 8 with info bit 12 set and the line's address, and counted once in ``ERR_COUNT_OTHER``. A later demand read gets the poison from memory, or good data after the injected error. Written
   * - ``prefetch_failed_overflow``
     - Small build only. One more full-line write of slice 0 around the cache fails (SLVERR) than ``FAILED_TABLE`` holds. Host 0 then reads a stride-1 stream one line at a time with degree 1 and distance 1, whose lines the hash spreads over both slices. No line of slice 0 may be read from memory before its demand read, every demand read that slice 0 serves from memory must return every word poisoned, and the counters must show slice 0's prefetches as outcome drops and slice 1's as fills. Written
   * - ``prefetch_race_reads``
     - ReadShared, ReadOwn and ReadOnce reach P2 while the prefetch's fill is outstanding (memory latency 300) and take it over, with one memory read of the line, ``PF_FILLED`` and ``PF_USEFUL`` up by one and the line cached CLEAN or DIRTY. Each read kind after the fill hits the PREFETCHED line and leaves it CLEAN. A read ordered first drops the prefetch at P2. Prefetches of one line from two hosts end as one fill and one order drop, and a prefetch of a PREFETCHED line is dropped at P3. Written
   * - ``prefetch_race_writes``
     - A prefetch of a line owned clean or dirty is dropped at P3 and snoops nobody. One behind a read that snoops a slow dirty owner is dropped at P2. A WriteBack sent from 6 cycles before to 12 cycles after the training drops the prefetch at P2 or P3 and the line is never read again. A WriteBack and a WriteNoSnoop written around the cache (empty mask) hold the prefetch's read until their write response, so the PREFETCHED line holds the written bytes. WriteNoSnoop of a whole and of a partial line, on a filled prefetch and behind an outstanding one, hits the PREFETCHED line once (useful) and leaves it DIRTY. A CleanEvict by a sharer, on a filled prefetch and behind an outstanding one, leaves the line PREFETCHED and counts nothing. Written
   * - ``prefetch_race_maintenance``
     - A prefetch of a line whose directory eviction waits on a slow owner's SnpInv is dropped at P2. Flush range and scrub over a PREFETCHED line leave it PREFETCHED, count it neither useful nor unused and write it nowhere, with a second stream running during each command. Written
   * - ``prefetch_invalidate_range``
     - PF-8. Lines 0x103 to 0x1FF of a 1,024-line block are invalidated with four PREFETCHED lines inside the range (degree 4, distance 16). Host 0 reads lines 0x100 to 0x102 during the command, and in a second command the command starts 6 cycles after the third of those reads. No line of the range may be cached at the end, and every prefetch issued must age out at P0 while the walk holds it, be killed by a walk operation or dropped at P3, or fill and be counted unused. In the first command none of the four may fill. Written
   * - ``prefetch_ownership_chain``
     - PF-6. Host 0 reads X - 3 to X - 1, and hosts 0 and 1 then send ReadOwn X with the gap after the third read swept from 0 to 20 cycles. Each pair must complete within 80 cycles, with one memory read of X. Written
   * - ``prefetch_ownership_conflict``
     - PF-7. Hosts 0 and 1 send ReadOwn X while host 2's stream asks for a line of X's slice and directory set. The stream's first two reads go ahead, and its third, which falls in another slice so that only the prefetch meets the ReadOwns, comes 0 to 20 cycles before the ReadOwns and then 0 to 60 cycles after them, which covers B's successor pass. Each pair must complete within 80 cycles, with one memory read of X. Written
   * - ``prefetch_directory_victim``
     - PF-9. X has a shared entry and no cache copy, and its prefetch waits on a 400-cycle memory read while a hit on Y needs a directory way in X's full set. The other entries of the set belong to a class with no ways, so that the prefetch's fill cannot evict Y where cache and directory sets coincide (64-host build). The read of Y must complete within 100 cycles, X's sharer must not be snooped, and the prefetch must fill. Written
   * - ``prefetch_budget``
     - Up to two streams per slice, one per host, read into 1,500-cycle memory with degree 4 and distance 32. ``PARAM3`` must give the build's streams and prefetch trackers, ``PF_DROP_SLICE`` must count budget drops, and a demand miss beside the full budgets must complete within the memory latency plus 100 cycles. Written
   * - ``prefetch_masks``
     - Prefetches of a class with an empty mask and with every allowed way pending under a slow demand fill are dropped at P3 without a memory read. Through a one-way mask the second prefetch of a set replaces the first in that way, counted unused and not written back, while another class's line stays. A class throttled by a limit of rate 1 and burst 0 trains, offers nothing, and loses its head at the port. Written
   * - ``prefetch_ecc``
     - A single-bit address tag and tag state in another way of the prefetch's set (type 1), a double-bit address tag (type 4) and a double-bit tag state (type 5) each drop the prefetch at P3 with one record and count. A double-bit state in the line's own directory entry drops it with nothing logged, and the next read logs type 5. Written
   * - ``prefetch_counters``
     - PF-10 and PF-11. ReadShared, ReadOwn, ReadOnce, CleanEvict and WriteNoSnoop (whole and partial) meet a PREFETCHED line, with and without a single-bit tag error in another way of the set. Each counts useful once (CleanEvict never) and leaves the line CLEAN, DIRTY or, for CleanEvict, PREFETCHED, and a second hit counts nothing. A PREFETCHED line whose tag state takes a double-bit error is written back by the next pass of its set and logged as type 5, and the identities hold with it counted as lost. A cancelled WriteBack on a PREFETCHED line is not reached, because the host model sends a WriteBack only for a line it holds dirty, which no prefetch fills. Written
   * - ``prefetch_enable_change``
     - A stream read one line at a time checks exact counts across a degree change (4 to 1) and a distance change (16 to 2), both written without byte lane 0, and then a whole-word write of the same values, which counts as a region write and clears the stream so that it must be confirmed again. Enables, region, degree and distance then change at random under mixed traffic, and with every bit clear the port, router and slice counters must stay still. Written
   * - ``prefetch_reset``
     - A reset during mixed traffic with prefetching on for every host. ``PREFETCH_ENABLE`` must read 0, ``PREFETCH_CONFIG`` 0x00100400, every counter 0 and no line PREFETCHED, traffic at reset values must move no counter, and one stream enabled again must fill one line. Written
   * - ``prefetch_class_change``
     - PF-12. Host 0's class is written at offsets of -4 to 16 cycles from the third training read of lines that hit, once alone and once with a one-cycle throttle pulse of the old class. The prefetch must be charged exactly one line to the old or the new class, and without the pulse the charge must move from the new class to the old one exactly once as the offset grows. Written
   * - ``prefetch_config``
     - Enables, region, degree and distance are written under traffic. A region write must clear every queue, counted as port drops, and a degree or distance write must clear nothing. Clamped values must read back as stored
   * - ``bw_accuracy_prefetch`` and ``wp3_wait_bound_prefetch``
     - PF-2. The regulation tests run again with prefetching on for every host from reset, against the bounds as stated. The detector must have issued prefetches in ``bw_accuracy_prefetch``
   * - ``ownership_contention_prefetch``
     - Hosts 0 and 1 send ReadOwn of a cold line in one cycle while the last host streams with every host prefetching, six times. Each pair must complete within the 80 cycles of ``ownership_contention``. The stream stops sending from four cycles before each pair until the pair completes, so that only its prefetches meet the pair. The same pairs beside the stream with prefetching off are reported, not checked
   * - ``random_prefetch``
     - PF-5. Random traffic on a pool of lines beside strided streams, one host a stream, at strides from -2 to 7 lines. Two streams in three read lines that nothing writes, and the others walk pool lines that other hosts own and write. The demand offered is held to what two hosts a slice would offer, because a prefetch enters a slice only in a cycle in which the slice's demand queue is empty. Prefetching is on for every host. Two or three segments each draw a region, degree and distance, applied in a gap in the traffic. Read errors are injected into 30% of the prefetch reads as above (``+read_error_percent=`` sets the share) and kept on some other read-only lines. Single-bit flips hit the tag, directory and data arrays, double-bit flips only clean data, and double-bit flips of the directory state or pointers lose the entries of some read-only lines. Every read is checked, the prefetch checkers must hold, and the drained counters must satisfy the identities with the modelled candidates. At least one prefetch must be issued and one read error injected

The stream tests step their own copy of the training steps on every request that a port accepts. Once the block has drained, ``PF_ISSUED`` + ``PF_DROP_PORT`` must equal the candidates that it produced, and every line read from memory must be one that it asked for or a demand line read after its request was sent. Every line of a run is new, and a run starts from a reset where the lines of the runs before it could fill half of the cache's ways. Each demand line is read from memory once, by its own read or by a prefetch's. The memory reads must then equal the demand reads less ``PF_USEFUL`` plus ``PF_FILLED``, and ``PF_FILLED`` must equal ``PF_USEFUL`` + ``PF_UNUSED`` plus the prefetched lines that no host read. The share of demand reads served with no memory read of their own is ``PF_USEFUL`` over the demand reads. ``PF_USEFUL`` must lie between the demand lines read from memory before their request was sent and the demand lines that the model asked for. The large build's ``prefetch_random``, whose traffic reads lines again, checks the candidates and the accounting identities only.

The other prefetch tests run on the small and 64-host builds and ``random_prefetch`` on every build with a detector. The stream tests run on every build with a detector, except that the large build runs only ``prefetch_stream``, ``prefetch_all_hosts``, ``prefetch_random``, ``prefetch_hit_latency`` and ``ownership_contention_prefetch``, and the regulation variants run where their own tests do. On the one-slice build, which has no detector, ``registers`` must read zero streams in ``PARAM3`` and ``PREFETCH_ENABLE`` must ignore writes.

The written tests check every host read against the reference model. After each step they check how far the nine counters moved, exactly where the outcome is fixed and in the part that is fixed where timing leaves a choice, and the accounting identities with the PREFETCHED lines counted in the tag arrays. They run on the large, small, 64-host, full-map and sixteen-slice builds (``make test-one TEST=small/prefetch_race_reads``). The other prefetch tests run on the small and 64-host builds, ``random_prefetch`` on every build with a detector, and ``prefetch_stream`` and ``prefetch_random`` also on the large build. On the one-slice build, which has no detector, ``registers`` must read zero streams in ``PARAM3`` and ``PREFETCH_ENABLE`` must ignore writes.

Checkers and cover points
~~~~~~~~~~~~~~~~~~~~~~~~~

A bound checker asserts on every prefetch pass that it sends no snoop, no response and no data to a host, writes no directory entry except the ECC correction of a first pass, and allocates only in its class's mask. The host port checker asserts that a prefetch offer depends on no ready, and the router checker that the slice takes the prefetch register only when the demand queue is empty.

.. list-table::
   :header-rows: 1

   * - cover point
     - test
   * - a stream confirmed by its third access
     - ``prefetcher``, ``prefetch_stream``
   * - a push that finds the queue full
     - ``prefetcher``, ``prefetch_stream``
   * - a head dropped for its age at the port
     - ``prefetcher``, ``prefetch_removal_saturated``
   * - a router register entry dropped for age, fence, enable and throttle
     - ``prefetch_removal_saturated``, ``bw_accuracy_prefetch``
   * - a prefetch dropped at acceptance with the tracker budget full
     - ``prefetch_stream``
   * - a prefetch dropped at P0 for its age
     - ``prefetch_hit_latency``
   * - a prefetch dropped at P2
     - ``prefetch_race_reads``, ``prefetch_race_writes``
   * - each P3 drop of the Prefetch in the slice table
     - ``prefetch_race_writes``, ``prefetch_masks``, ``prefetch_ecc``, ``prefetch_poison``, ``random_prefetch``
   * - a late prefetch, with a demand read chained behind its fill
     - ``prefetch_stream``
   * - a PREFETCHED line hit (useful) and one evicted unhit (unused)
     - ``prefetch_stream``, ``prefetch_random``
   * - a poisoned fill that installs nothing
     - ``prefetch_poison``

The slice's prefetch cover points are in ``dmsc_slice_prefetch_cover``, which is in the required cover list, and ``dmsc_slice_prefetch_pending_cover``, which holds the points that no passing small-build run reaches yet. We ran the small build's prefetch tests (the stream, random and race lists) with these checkers bound and the top-level prefetch tests merged in, then ``make coverage-runs`` and ``make coverage-report``. We did not run ``make coverage-units``, so the report missed the points that only the unit models reach. Ten of the 25 prefetch runs passed, and every point of the required checker was hit by them:

.. list-table::
   :header-rows: 1

   * - cover point
     - passing runs that reach it
   * - ``c_age_drop``
     - ``prefetch_invalidate_range``, ``prefetch_removal_saturated``
   * - ``c_p3_allocate``, ``c_filled``
     - ``prefetch_class_change``, ``prefetch_counters``, ``prefetch_directory_victim``, ``prefetch_invalidate_range``, ``prefetch_masks``, ``prefetch_ownership_chain``
   * - ``c_p3_drop_ecc``, ``c_p3_drop_lost``
     - ``prefetch_ecc``
   * - ``c_p3_drop_failed``, ``c_poisoned_invalidate``
     - ``prefetch_poison``
   * - ``c_p3_drop_invalidate``
     - ``prefetch_invalidate_range``
   * - ``c_p3_drop_no_way``
     - ``prefetch_masks``
   * - ``c_outcome_drop``
     - ``prefetch_ecc``, ``prefetch_invalidate_range``, ``prefetch_masks``, ``prefetch_poison``
   * - ``c_useful``
     - ``prefetch_counters``, ``prefetch_ownership_chain``
   * - ``c_unused``
     - ``prefetch_invalidate_range``, ``prefetch_masks``
   * - ``c_late_chained``, ``c_late_takeover``
     - ``prefetch_ownership_chain``

The pending points are the budget drop at acceptance, the P2 order drop, the kills at P1, P2 and P3, and the P3 drops on a hit and on an exclusive directory entry. The runs that should reach them stop earlier on the tracker order and tracker entry checkers.

Formal proofs
-------------

``make formal`` runs the proofs in ``dv/formal``, one ``.sby`` file and one harness per unit, at the small sizes listed below. They cover what random simulation reaches least often: a full queue that fills and drains in the same cycle, a credit returned in the cycle it is spent, an ID released in the cycle another is handed out, and directory entries that only a rare mix of sharers and requests produces. A run passes only when the prover reports PASS, so a failed, undecided or timed-out run fails the target. ``make formal-one PROOF=fifo/ram_4`` runs one of them, and the logs are kept in ``build/formal``.

The queues are checked by following one entry. The harness picks an arbitrary push, counts the entries ahead of it, and checks that it leaves with its own data after exactly those entries. Because the push is arbitrary, a lost, repeated or reordered entry fails the proof. A reference count checks the level, the flags and the bound. The RAM path of the FIFO is only built above 4096 bits of storage, so it is proved at 1025 bits by 4 entries with four data lanes compared. The other lanes share every pointer and enable with those four.

The directory proof is an induction over one update. Given a legal entry, a set of hosts that may hold the line inside what the entry names, and a request from an enabled host, the harness applies the snoops and the request to that set and checks the next entry. A legal entry has distinct valid pointers to existing hosts, at least one of them when shared, exactly one in the first slot when exclusive, and none in I or broadcast mode. The decision has no state, so one step is a complete proof.

The victim mask proof takes ``dmsc_tag_victim`` with free valid, pending, mask and RRPV inputs, and forms the allowed ways from the mask and the pending ways as P2 does. It computes the expected age step on its own, from the oldest allowed RRPV or a free invalid allowed way. The choice has no state, so one step is a complete proof. The same choice properties are assertions of ``dmsc_way_mask_checker``, bound in the tag check, which also asserts on every pass that an allocated way is in the mask and not pending, that a pass of no class sees every way, that a whole line goes around the cache only on a miss whose request allocated nothing or whose mask is empty, that an update pass whose allowed ways are all pending neither allocates nor goes around, and that the no-allocate flag is raised only under an empty mask. Its times are from ``make formal-one``. A copy of the chooser that aged every way, and one that aged only the allowed ways and so left pending ways of the mask unaged, each failed it.

The rotate encode proof compares ``dmsc_rotate_encode``, which both directory victim choices use, with a search that rotates the request down by the start, takes its lowest set bit and counts the offset back, for every start below the width and also for an empty request. A copy whose upper search began one bit past the start failed it, and so did a copy whose empty index wrapped only above the width, at three bits. Its times are from ``make formal-one``.

The tracker proof drives ``dmsc_tracker`` through its ports only, from a model of the tag pipeline. New requests enter P1 at once or through one staging register, P2 orders each new pass from the tracker's own chain outputs and drops a pass that joins a chain, P4 decides with free snoop targets, fill, response and CompAck, and P7 reports the pass done. Snoop responses, fills, response sends and deliveries, and CompAcks come at arbitrary times, but only for what a tracker waits on. Evictions, maintenance, write and snoop data, read data, replays and host removal are held off. The latency bound counts only the cycles in which a request is the oldest busy one on its line and waits on nothing outside the trackers, and it must stay at 9 or below. The proof is bounded at 15 cycles after reset, which is what fits in about three minutes of processor time. Within that depth a bound of 8 fails at cycle 14, and a tracker copy whose chain compare never hits fails at cycle 8. Chains longer than two requests and the latency of requests that wait behind others are only reached in simulation.

The error log proof reads ``dmsc_error_log`` through its ports only, from free reports on every input and free clears. The harness keeps the reports of the last three cycles and the log's own outputs of the cycle before, and checks that each count grows by exactly the errors of its class reported three cycles earlier and holds at 0xFFFFFFFF, a slice protocol report and a host report counting the number they carry, that the first record changes only while the log is empty and then takes the earliest report of its cycle, that the last record takes the latest report of every cycle that has one, that the overflow flag is set by the second uncorrectable or fatal report since a clear, and that every interrupt cause follows its reports by one cycle. A clear drops the reports of the cycles before it and keeps those of its own cycle, and it drops no cause. These delays are the register timing, because the register block reads the log's outputs as they stand. The counts depend only on the last three cycles, so k-induction of length 8 proves them. Whether the log is empty is not seen at the ports, so the records, the overflow flag and the causes are proved by abc pdr. Each property group is its own task.

The prefetch pass proof takes the P3 request decision, its maintenance and removed-requester overlay and the P4 commit, connected as the tag check connects them, with the opcode fixed to Prefetch and every set content, flag and host enable free. A prefetch runs on a request tracker and gets no grant, so the harness holds the eviction, maintenance, scan and forget flags low, and a later pass is the invalidate pass after a poisoned fill. The first pass must not snoop, answer, send data or ask for a CompAck, start a probe, claim or defer an eviction, reserve a way, rerun or replay. It writes a directory row only for a corrected directory entry, and that row changes one way, to its corrected entry or to I after a lost tag. It allocates only on a miss whose directory entry is neither exclusive nor lost, outside the failed-write table, while that table has not overflowed and while no invalidate range is busy, and writes the way PREFETCHED. The invalidate pass asks for no fill and writes no directory entry, unless it replays after a cache ECC correction like any other pass. At P4 the directory write of a prefetch pass needs a directory ECC record and changes at most one way, and the decision sent to the tracker names no host. A cover task shows an allocation (also for a removed requester), a directory correction, a drop and an invalidate pass that writes its way at P4, so the assertions are not met only by passes that do nothing. We planted seven faults, one per copy of the RTL, and each failed the proof: the prefetch unmasked from the directory row, from broadcast and from the replay, the failed-write check left out, a fill on the invalidate pass, the P4 valid taken without the kill, and a P4 keep mask that dropped ways. A prefetch pass must also never take over a line, since only a read does.

The detector proof follows one pushed candidate through the port queue, as the queue proofs do. It asserts that nothing is pushed or offered while the detector is not enabled, that every candidate lies in the region of its access and that no access makes more candidates than its degree, and that no candidate appears without an access two cycles before. Its cover run, ``prefetcher_cover``, shows an access that makes the full degree of four, one that makes fewer than its degree, a tracked entry that leaves the queue with its own line and a clear with entries queued. Copies of the detector that ignored the region, ignored the degree, offered while disabled or trained without a valid access each failed the proof. At depth 4 they fail by an undecided induction, which fails the target, and at depth 8 the base case gives a trace. The times of the two prefetch proofs come from ``make formal-one`` for each run.

Each property is also a concurrent assertion in the bound checkers, so the unit and top-level tests check it too. The directory checker takes the most that a legal entry allows as the holder set, which covers every smaller one. The ``directory`` unit testbench pulses a clock for it once per pass.

.. list-table::
   :header-rows: 1

   * - proof
     - unit
     - parameters
     - properties
     - engine
     - depth
     - time (s)
   * - ``credit_count``
     - ``dmsc_credit_count``
     - ``MAX`` 3, 4
     - count equal to the credits held, ``available`` exactly when one is held, no count past ``MAX``
     - abc pdr
     - unbounded
     - 1.3, 0.9
   * - ``credit_return``
     - ``dmsc_credit_return``
     - ``CREDITS`` 3, 4
     - no credit beyond those owed, a credit in every cycle one is owed, none while disabled or in reset
     - abc pdr
     - unbounded
     - 0.7, 0.5
   * - ``fifo``
     - ``dmsc_fifo``
     - 4 bits by 3, 4, 5 and 8 entries on flops, 1025 bits by 4 on the RAM
     - tracked entry order and data, level, ``m_valid``, ``s_ready``, no overflow
     - abc pdr
     - unbounded
     - 1.7, 2.8, 5.3, 15.9, 9.9
   * - ``skid``
     - ``dmsc_skid``
     - 4 bits
     - tracked entry order and data, ``m_valid``, ``s_ready``, at most two entries
     - abc pdr
     - unbounded
     - 1.2
   * - ``axi_id_pool``
     - ``dmsc_axi_id_pool``
     - ``COUNT`` 3, 4
     - no ID handed out while held, ``outstanding`` equal to the IDs held, an ID offered whenever one is free
     - abc pdr
     - unbounded
     - 2.0, 6.4
   * - ``directory``
     - ``dmsc_directory``
     - 3 hosts and 2 pointers, 4 and 1, 5 and 3, 4 hosts full map, 2 ways
     - next entry legal, every holder named or the entry in broadcast mode, an exclusive entry with no holder but its owner, the hit way written, no change without a first pass or a way, an unreadable entry cleared with a snoop to every enabled host, the row formed per way naming the same way and entry as the selected write
     - smtbmc yices
     - complete at one step
     - 1.6 to 2.5 each
   * - ``victim_mask``
     - ``dmsc_tag_victim``
     - 4 and 5 cache ways
     - a victim exactly when a way of the mask is not pending, the victim in the mask and not pending, an invalid victim when an allowed way is invalid, no RRPV change outside the mask on an allocation, the same age step for every other way of the mask, pending or not, and the victim inserted
     - smtbmc yices
     - complete at one step
     - 0.6, 0.5
   * - ``rotate_encode``
     - ``dmsc_rotate_encode``
     - 3, 4, 6, 8 and 16 request bits
     - the index and found flag of the rotated search, also for an empty request, and a found index on a set bit
     - smtbmc yices
     - complete at one step
     - 0.6, 0.5, 0.6, 0.7, 0.6

   * - ``error_log``
     - ``dmsc_error_log``
     - 2 slices, 1 memory port and 2 hosts, and 3, 2 and 3
     - each count grows by exactly the errors its class's reports carry and saturates at 0xFFFFFFFF, the first record written only while the log is empty, the last record, the overflow flag, every interrupt cause, the clear
     - smtbmc yices for the counts, abc pdr for the rest
     - unbounded, the counts by k-induction of length 8
     - 6.5, 27.2, 1.7 and 7.8, 51.1, 2.4 (counts, records, causes)
   * - ``regulator``
     - ``dmsc_bandwidth_regulator``
     - 2 slices and 2 classes, bursts up to 7 lines and up to 4,095
     - every count between the debt floor and the burst of the cycle before, each class throttled exactly while its count is negative, the first enabled update starting from the burst in force, and the count after reset
     - abc pdr for the small bursts, smtbmc yices for any burst
     - unbounded, any burst by k-induction of length 4
     - 2.3, 0.7
   * - ``tracker``
     - ``dmsc_tracker``
     - 16 trackers (10 for requests), 2 hosts, 2 lines
     - a request takes a free tracker, a request is taken exactly when a tracker was free in the cycle before and was not taken in it, no tracker freed before its request was issued, requests of one line complete in arrival order, only the oldest busy request of a line is decided or answered, a continuation offered only to a request whose older requests of the line are all done by the next cycle, no protocol error, at most 9 cycles of the trackers' own per request
     - abc bmc3
     - 15 cycles
     - 178
   * - ``prefetcher``
     - ``dmsc_prefetcher``
     - 2 streams and 2 slices
     - nothing pushed or offered while not enabled, every candidate in its access's region, at most the degree per access, no candidate without an access, tracked entry order and line, queue count, head age and drops
     - smtbmc yices
     - k-induction of length 4
     - 7.9
   * - ``prefetcher_cover``
     - ``dmsc_prefetcher``
     - 2 streams and 2 slices
     - covers of the full degree, fewer than the degree, a tracked entry leaving the queue and a clear with entries queued
     - smtbmc yices
     - 12 cycles
     - 1.4
   * - ``prefetch_pass``
     - ``dmsc_tag_decide``, ``dmsc_tag_decide_maint``, ``dmsc_tag_commit``
     - 3 hosts and 2 pointers, 2 hosts full map, 4 cache and 4 directory ways, 2 slices
     - no snoop, response, data, CompAck, probe, eviction, reservation, rerun, replay or takeover for a prefetch, a directory row only for a corrected entry, allocation only on an allowed miss in the PREFETCHED state, the invalidate pass, the same at P4, and a cover task for allocation, correction, drop and invalidation
     - smtbmc yices
     - k-induction of length 3, covers within 4 cycles
     - 7.4, 6.7, 9.3 (cover)

The times are the processor seconds that ``make formal`` printed for each run, in one run with two jobs on a shared machine. The whole target took 183 processor seconds and 212 seconds of wall time before the error log proof was added, whose times come from ``make formal-one`` for each task, and the ``fifo`` times are from a later run, which added the 5-entry case. The regulator's times come from ``make formal-one`` for each task. The tracker's figure is from ``make formal-one PROOF=tracker`` after the CompAck hand-off, which lets a successor be offered its pass in its predecessor's last cycle, and took about ten minutes of wall time on a heavily loaded machine. The tracker's latency bound is checked only by the proof, because in simulation it depends on answers that the checkers do not see. The tracker's order assertions are in ``dmsc_tracker_order_checker``, which reads the tracker's ports. The error log's properties are the assertions of ``dmsc_error_log_port_checker``, which reads the log's ports, and the error log unit test carries ``ERR_COUNT_OTHER`` past its limit in simulation.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - test
   * - a late back-invalidation SnpInv crossing a WriteBack of its line, which gets WbCancel
     - ``dir_evict_writeback_race``
   * - a WriteBack granted while an eviction that needs its way is in flight, with no back-invalidation sent
     - ``dir_evict_writeback_race``
   * - the written data left its host exactly once, and the back-invalidation count matches the snoops seen
     - ``dir_evict_writeback_race``
   * - a broadcast entry whose sharers all dropped silently, emptied by ReadOwn, then a round within the pointer count with no broadcast snoop
     - ``broadcast_then_silent_drop``
   * - a full directory set of broadcast entries, one evicted with a SnpInv to every host, then the line back in pointer mode
     - ``broadcast_then_silent_drop``
   * - an owner's line read by another host with no line held past the pointer count, and no broadcast snoop
     - ``zero_broadcast``
   * - a double-bit error in a dirty word, poisoned for every reader until a write covers the word, logged with address and syndrome
     - ``dirty_double_bit_read``
   * - a double-bit error in a clean word, served from memory without poison
     - ``dirty_double_bit_read``
   * - a single-bit error in a data word, corrected, written back and counted once, logged with the syndrome of the flipped bit
     - ``dirty_single_bit_read``
   * - single-bit errors in an address tag and a tag state, logged with the syndrome of the flipped bit, double-bit state errors on clean and dirty lines, and a fatal address tag error
     - ``tag_bit_errors``
   * - a data error and a tag error reported by one slice in one cycle, and protocol errors beside a data error, every one counted
     - ``slice`` unit test, ``regs`` unit test
   * - two failing entries in one set, each logged by a pass of its own with its own way and syndrome
     - ``slice`` unit test
   * - a flush of a dirty line with a corrected word, whose next reads report nothing
     - ``slice`` unit test
   * - a second upset of a word between a read and its rewrite, logged once as uncorrectable and written poisoned
     - ``slice`` unit test
   * - a second upset that turns a clean line's corrected word into a double-bit error before its rewrite, logged by the rewrite as type 6 with the syndrome of both flips, the line dropped and read once more from memory
     - ``slice`` unit test (a top-level test is not yet written)
   * - every request tracker of every slice busy on misses to slow memory while WriteBacks and snoop data arrive, with no memory port given more misses than it may have reads outstanding, and no port past that limit
     - ``trackers_full_writebacks``
   * - a request sent in the first cycle allowed after reset, and after a reset in mid-traffic
     - ``first_cycle_after_reset``
   * - two error reports of one slice in one cycle: data with tag or directory, and a pipeline error with a protocol error
     - ``errors_same_cycle``
   * - error reports of two slices in one cycle
     - ``errors_same_cycle``
   * - an error count carried past 0xFFFFFFFF, and every slice channel, memory port and host reporting in one cycle
     - ``error_log`` unit test
   * - a double-bit error that a clean line gains between its read and its write back, then the line evicted without another read
     - ``rewrite_clean_double``
   * - one pass that reads two failing entries
     - ``error_record_entry``
   * - a flush of a dirty line with a corrected or a double-bit word
     - ``flush_corrected_word``
   * - a write back after a read that meets a second upset of the word
     - ``rewrite_second_upset``
   * - a removed host that owes the CompAck of a ReadOwn, with another host's read chained behind it
     - ``removal_owed_compack``
   * - a deferred directory eviction whose own pass finds a removed owner
     - ``removal_deferred_eviction``
   * - a maintenance command refused while another is busy, and one with an unused opcode
     - ``maint_refused``
   * - a request of a removed host whose first pass finds a lost directory state
     - ``removal_lost_entry``
   * - a remove-host action for a line whose entry was evicted after the scan, in a set where the removed host owns the last way
     - ``slice/directed/removal`` unit test
   * - the slice named by the home ID of every line of a sequential and three strided streams
     - ``slice_spread``

The specification gives no numeric bound on request completion, only that it is set by the snoop and memory latencies a request waits on. The tests use the cycle watchdog of the host models, 20000 cycles unless a test sets another. For a request of a regulated class, the wait bound of the interface specification (Bandwidth regulation, Bounds) comes on top.

Coverage
--------

``make coverage`` reports line and branch coverage of the RTL under ``rtl/`` and the cover points of the bound checkers. It reads the data that ``make test`` leaves, so no harness is built a second time. The small harness is verilated with ``--coverage-line --coverage-user`` (``TB_COVERAGE`` and ``TB_COVERAGE_BUILDS`` in ``dv/tb/tb.mk``), and each of its top-level runs writes its counts beside its result. The small build keeps a full host vector in each directory entry, so the pointer mode, the overflow probe and broadcast entries come from the ``slice/wide`` unit test, which ``make coverage`` builds as a compiled model with the same options (``COVERAGE_UNITS``). A class reaches its debt floor only with more than 4,096 of its lines charged beyond its refill, far more than a top-level run keeps in flight, so the ``regulator`` unit test is built and counted the same way. The other harnesses are built without counters, because they slow every run and the large build's runs are already the longest in CI. ``.ci/run`` runs ``make coverage`` after ``make test``, and ``make coverage-runs`` runs only the top-level tests that the report reads. The data of the passing runs is merged by ``verilator_coverage``, and the annotated sources and the report are written to ``build/coverage``.

The checkers in ``rtl/checkers`` and the testbenches are left out of the line and branch figures. A line is covered when a statement block that spans it ran in some instance. Verilator places no point on a continuous assignment, so such a line counts only through the arms of its conditional operators. Every arm of an ``if``, ``case`` or conditional operator is a branch, and an ``if`` without ``else`` has an empty ``else`` arm.

The cover points are the labelled cover properties of the checkers in ``rtl/checkers/cover_checkers.f``. Each is counted over every instance and run, and the report lists its hits. They read the ports, the tracker valid vector, the error log's inputs, the regulator's counts and throttles and, like the directory checker, the inputs and outputs of the directory decision at P3.

.. list-table::
   :header-rows: 1

   * - checker, bound in
     - cover points
   * - ``dmsc_directory_cover``, tag check
     - each of the six request types meeting its line in state I (or missing), S, broadcast and exclusive, an S entry overflowing into broadcast, and a broadcast entry going back to pointers or to an owner
   * - ``dmsc_way_mask_cover``, tag check
     - a miss of a class with an empty mask, with one allowed way, and with every allowed way pending, and two passes of one host in P2 and P3 under different classes
   * - ``dmsc_tracker_cover``, tracker
     - every request tracker of a slice busy, every eviction tracker busy, every maintenance tracker busy
   * - ``dmsc_error_cover``, error log
     - each slice error type from 1 to 7, a memory read and a memory write error, a host protocol error, a refused maintenance command, each interrupt class and the log overflow
   * - ``dmsc_top_cover``, top
     - a WbCancel, a flush, invalidate, scrub and host removal running and a release of failed writes started within 16 cycles of a request, and a fence that finds its host owing a snoop response, data or a CompAck
   * - ``dmsc_bandwidth_regulator_cover``, bandwidth regulator
     - a throttle that rises, a throttle that falls, a count at the debt floor, and an enable written with a new burst

The target fails when lines or branches fall below 90%, when a cover point is missed or absent from the data, when a passing run left no data, when the data holds no point, and when an exclusion matches no point. Exclusions are listed in ``dv/coverage_exclusions.txt``, one per line as a file with an optional line range, or a checker file and a cover label, followed by the reason. Only code that no shipped build can reach, a defensive default or a simulation-only model may be listed. The list holds the SECDED width functions, which are evaluated only at elaboration, and the fault injection exports of the two RAM wrappers. No cover point is waived.

Broadcast entries exist only where the pointers are fewer than the hosts, so the WriteBack and the CleanEvict that meet one come from a directed case of the slice unit test. It runs on every unit build with at least two more hosts than pointers (``slice/wide``, ``slice/manyslice`` and ``slice/oddways``), and its counts come from ``slice/wide``. Every holder of a broadcast line is a sharer, so a WriteBack can meet the entry only after a snoop has taken its data.

* A host's dirty line is read by ``POINTERS + 1`` other hosts, and the host sends its WriteBack behind those reads. The first reader's snoop takes the data from the host's writeback buffer and the last reader's overflow probe moves the entry to broadcast. The WriteBack must get WbCancel.
* One of the readers then drops the line with a CleanEvict, which must get Comp and leave the entry in broadcast.
* A ReadOwn by a host outside the case must then snoop every other host and read the data that the first snoop returned.

.. list-table::
   :header-rows: 1

   * - measure
     - result
     - goal
   * - lines
     - 98.6% (2828 of 2868)
     - 90%
   * - branches
     - 97.0% (1172 of 1208)
     - 90%
   * - cover points
     - 55 of 55 hit, none waived
     - every one hit or waived

These figures come from ``make coverage-report`` on this tree, from the small-build runs of ``make coverage-runs`` and the ``slice/wide`` model of ``make coverage-units``. They were measured before the regulator's four cover points and its unit model were added, and ``make coverage`` has not run since. The lines, branches and least covered files match those of the last clean ``.ci/run``. The ten least covered files are listed below.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
   * - ``rtl/host/dmsc_slice_hash.v``
     - 50.0% of 18
     - 0.0% of 2
   * - ``rtl/ram/dmsc_ram_1r1w.v``
     - 45.5% of 11
     - 100.0% of 4
   * - ``rtl/slice/dmsc_line_split.vh``
     - 86.7% of 30
     - 50.0% of 4
   * - ``rtl/maint/dmsc_maint.v``
     - 94.3% of 106
     - 89.3% of 75
   * - ``rtl/slice/dmsc_mem_req_failed_table.v``
     - 90.9% of 22
     - 91.7% of 12
   * - ``rtl/mem/dmsc_axi_master.v``
     - 95.3% of 43
     - 91.7% of 24
   * - ``rtl/slice/dmsc_tag_decide_maint.v``
     - 99.2% of 262
     - 93.9% of 66
   * - ``rtl/slice/dmsc_tag_decide.v``
     - 98.8% of 254
     - 95.0% of 80
   * - ``rtl/common/dmsc_fifo.v``
     - 100.0% of 68
     - 95.1% of 41
   * - ``rtl/regs/dmsc_regs.v``
     - 98.7% of 149
     - 95.2% of 83

We measured the cost on a machine shared with other work and loaded well past its eight cores, so the figures vary. With the compiler cache off and two jobs (``make build/tb/small/build.status OBJCACHE= TB_BUILD_JOBS=2``), the small harness took 362 processor seconds to build without counters and 499 with them and the cover checkers, the second build under a heavier load. An earlier measurement, with line counters only and before the cover checkers, found 284 against 286. The 55 small-build runs of the tree before ``maint_refused``, run one at a time on both harnesses side by side, took 327 processor seconds without counters and 345 with them (1.06 times). The ``slice/wide`` model took 226 processor seconds to build and run when it was last timed alone, and the report takes a few seconds. ``make coverage`` adds about 4 to 7 processor minutes to CI.

Soak runs
---------

``make soak`` runs ``random_mix``, ``random_hot``, ``random_reset`` and ``random_soak`` on every build, outside CI. ``SOAK_SEEDS`` sets the number of seeds per test and build, from ``SOAK_FIRST_SEED``, and ``SOAK_SCALE`` multiplies the length of each run. ``random_soak`` mixes late snoops, CleanEvicts, WriteNoSnoops, memory read errors on lines that are only read, single-bit flips in the data, tag and directory RAMs, double-bit flips in clean data, and resets. Results and the log of each run are in ``build/soak``. The CI seeds of the random tests are unchanged.
