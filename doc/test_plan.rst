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
     - FIFO, arbiter, priority encoder, SECDED, RAM wrappers, skid, credit counters
     - data order, fairness, every single and double bit flip, RAM contents, credit counts, reset in traffic
   * - ``datapath/data_array`` and variants
     - data array
     - contents, SECDED correction and detection, bank write queue order and completion, fixed read latency, and a way count that is not a power of two
   * - ``datapath/snoop_engine`` and variants
     - snoop engine
     - every snoop sent once, per-host order, offers held until taken, one-cycle broadcast, event counts
   * - ``datapath/mem_req`` and variants
     - memory request unit
     - read after write per line, one write per line, failed-write poison and overflow, release, out-of-order memory
   * - ``directory`` and variants
     - directory decision
     - next entry, snoop targets, the record a head keeps until it completes, and victim choice in every entry state against a model of the documented rules
   * - ``slice``, ``slice/wide``, ``slice/manyslice``, ``slice/oddways``
     - whole slice
     - every flow, chains and the completion handoff, set-packed random traffic with late snoops and acknowledgements, error injection into the tag, directory and data RAMs with the logged syndrome of corrected tags and a second read after each data error, the full directory set, the overflow probe, and in four states no unknown in the tracker entries' host, chain link, record way and live mask or the send admission after reset, nor in the pipeline's record way and live mask or the bank write queue head while valid. ``slice/oddways`` has 12 cache ways and 6 directory ways
   * - ``slice/directed``, ``slice/directed/small``, ``slice/directed/oddways``
     - whole slice
     - the owner-to-reader handoff on the one-pointer build: SnpInv to the dirty owner, no broadcast, the dirty data in the cache and at the reader, an entry that names the reader alone, and a third reader served from the cache. Then broadcast victims with and without a recorded broadcast way, and the deferred eviction's preference of an exclusive way over a broadcast one when every way is recorded. Last, a WriteBack granted on a hit in a full cache set, whose data is held back while misses take the set's other ways, must land in its own way and read back. ``slice/directed/small`` runs them with a sharer vector, where the victim cases do not apply, and ``slice/directed/oddways`` with 12 cache ways and 6 directory ways
   * - ``host``
     - host port, router, crossbars
     - credits after initialization, egress credit spending, snoop path independence, hash, fairness, beat order
   * - ``mem/*``
     - AXI master, memory crossbars
     - ID reuse, out-of-order returns, error responses, write data before or after its address, port hash
   * - ``maint``
     - maintenance engine and walkers
     - command phases and their order (directory walk, drain, cache walk, drain), every set scanned once per walk plus a second scan after an error, one action per wanted way on a maintenance tracker, drains against a snapshot of busy trackers and writes, the removal fence waits, background scrubs with commands held behind them, and write errors in ``MAINT_STATUS``, against a model of the slices at three sizes
   * - ``regs``
     - registers
     - every register against a model, counters, error log, interrupts

Top-level tests
---------------

Each top-level test runs on the small, large and corner builds (64 hosts with one pointer, full map, one slice, sixteen slices), with a fixed seed and random initial state.

* Flows: ``read_shared``, ``read_own``, ``read_once``, ``read_once_by_owner``, ``write_no_snoop``, ``write_back``, ``write_back_cancel``, ``clean_evict``, ``snoop_inv``, ``snoop_data``, ``comp_ack``, ``illegal_opcode``.
* Review findings: ``dr1_dirty_owner_drop``, ``dr2_sharer_write``, ``dr2_owner_write``, ``dr3_evict_then_write_around``, ``dr5_same_line_ack_sweep``, ``dr6_bresp_poison``, ``dr13_miss_bandwidth``.
* Errors and registers: ``read_error_poison``, ``registers``, ``reset_idle``. On the small build ``fault_inject_smoke`` also flips data, tag and directory bits in the RAM models and checks the correction, refetch or poison and the log record of each.
* Random: ``random_mix``, ``random_hot`` and ``random_reset``, with backpressure on every channel, late snoop answers and reset in mid-traffic.
* Corner cases: ``dir_evict_writeback_race``, ``broadcast_then_silent_drop`` (only where the pointers are fewer than the hosts), ``dirty_double_bit_read``, ``dirty_single_bit_read``, ``tag_bit_errors``, ``trackers_full_writebacks`` and ``first_cycle_after_reset``.
* Targets: ``hit_latency``, ``ownership_contention``, ``bandwidth``, ``zero_broadcast``, ``broadcast_counter``.
* Maintenance, on every build:

  * ``flush_range`` flushes lines in every host and cache state, then checks that memory holds the last write of each line, that no host keeps a line in UC or UD, and that a second flush writes nothing. It also starts a flush while a directory eviction's dirty data is still on its way, and meets a memory write error that ``MAINT_STATUS`` and the error log must report.
  * ``invalidate_range`` checks the exact outcome with no other traffic (no copy left, memory current, a miss on every later read, no hit or miss counted, one eviction per cached line). It then runs an invalidate under heavy traffic into full directory sets and checks that it ends within a bound derived in the test from the set counts.
  * ``host_removal`` stops a host that holds dirty and clean unique lines, owes snoop responses as owner and as sharer, owes a CompAck, has promised snoop data, holds granted writes without data, has a WriteNoSnoop waiting in the slice and owes the SnpInv of a directory eviction of a line it owns, while other hosts have requests chained on those lines and send more in every cycle around the fence. A second directory set is held by the host's ReadOwns of lines it already owns, whose CompAcks come late, so a read of another line of that set defers its eviction. The deferred eviction must snoop the host only after the CompAck ahead of it, from its own pass, and its SnpInv is still unanswered at the fence. The host's last ReadShared and ReadOwn leave it just before the fence, and their data must never reach it, also after it is enabled again. That ReadOwn may be decided on either side of the fence, so its line may read poisoned or unchanged, and the first read settles which. Owned lines, the one whose ReadOwn owes its CompAck included, must read poisoned, the others their last write, and every request of the other hosts must complete. The host is then enabled again and runs traffic.
  * ``scrub`` injects single and double bit errors into directory entries and checks the correction, the snoops, the counts, the interrupts and the error records, down to the directory set and way of each entry, on command and by the interval. A host lets its clean copy go before the scrub that drops an entry with a double-bit tag error, because that drop leaves the copy named nowhere.
  * ``random_maint`` mixes flush, invalidate, scrub and release commands into random traffic and checks, at the end of each range command, memory against the values each line held since the command, and every host copy against its grant time.
  * ``random_removal`` removes a random host two or three times under random traffic and enables it again after each removal. The leaving host keeps sending reads and WriteBacks, drops lines silently, and often stops answering snoops, data and CompAcks some cycles before the fence. Its CleanEvicts, WriteNoSnoops and ReadOwns are let settle first, because their outcome depends on where the fence finds them. A host that stops answering first takes one more line by ReadOwn and keeps its CompAck, and the last leaving host always does so if no removal has met such a ReadOwn yet. Lines the host owned, including those it dropped silently in UC and is still named owner of and those whose CompAck it still owes, must read poisoned, and every other line its last write.
  * ``maint_reset`` resets the block part way through a walk and checks that a request sent in the cycle after the first credit pulse completes, that the maintenance registers read their reset values, and that the next command runs.
* Case files in ``dv/tests/cases/``, among them every counterexample of the protocol models.

A ReadOnce carries no acknowledgement, so the next request to its line can be answered before its data arrives. The host model checks it against every value the line takes from the end of the cycle in which the ReadOnce is accepted to the arrival of its last beat, and both beats must come from one of those values.

Every top-level test checks the directory invariant on every cycle. Each host that a host model may hold a line in must be covered by the line's directory entry or by a busy tracker on the line, unless the entry is in broadcast mode. The view of the directory comes from a bound monitor. A test that moved data fails when the view saw no entry, so the check cannot pass by not running.

The error tests flip bits in the RAM simulation models from the testbench. The expected outcome of each flip is the one in the interface specification, and the model of each line is told of the poison before the read that should return it.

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
   * - every request tracker of every slice busy on misses to slow memory while WriteBacks and snoop data arrive, with no memory port given more misses than it may have reads outstanding, and no port past that limit
     - ``trackers_full_writebacks``
   * - a request sent in the first cycle allowed after reset, and after a reset in mid-traffic
     - ``first_cycle_after_reset``

The specification gives no numeric bound on request completion, only that it is set by the snoop and memory latencies a request waits on. The tests use the cycle watchdog of the host models, 20000 cycles unless a test sets another.

Soak runs
---------

``make soak`` runs ``random_mix``, ``random_hot``, ``random_reset`` and ``random_soak`` on every build, outside CI. ``SOAK_SEEDS`` sets the number of seeds per test and build, from ``SOAK_FIRST_SEED``, and ``SOAK_SCALE`` multiplies the length of each run. ``random_soak`` mixes late snoops, CleanEvicts, WriteNoSnoops, memory read errors on lines that are only read, single-bit flips in the data, tag and directory RAMs, double-bit flips in clean data, and resets. Results and the log of each run are in ``build/soak``. The CI seeds of the random tests are unchanged.
