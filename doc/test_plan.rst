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
     - every flow, chains and the completion handoff, set-packed random traffic with late snoops and acknowledgements, error injection into the tag, directory and data RAMs, the full directory set, the overflow probe. ``slice/oddways`` has 12 cache ways and 6 directory ways
   * - ``slice/directed``, ``slice/directed/small``, ``slice/directed/oddways``
     - whole slice
     - the owner-to-reader handoff on the one-pointer build: SnpInv to the dirty owner, no broadcast, the dirty data in the cache and at the reader, an entry that names the reader alone, and a third reader served from the cache. Then broadcast victims with and without a recorded broadcast way, and the deferred eviction's preference of an exclusive way over a broadcast one when every way is recorded. Last, a WriteBack granted on a hit in a full cache set, whose data is held back while misses take the set's other ways, must land in its own way and read back. ``slice/directed/small`` runs them with a sharer vector, where the victim cases do not apply, and ``slice/directed/oddways`` with 12 cache ways and 6 directory ways
   * - ``host``
     - host port, router, crossbars
     - credits after initialization, egress credit spending, snoop path independence, hash, fairness, beat order
   * - ``mem/*``
     - AXI master, memory crossbars
     - ID reuse, out-of-order returns, error responses, write data before or after its address, port hash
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
* Targets: ``hit_latency``, ``ownership_contention``, ``bandwidth``, ``zero_broadcast``, ``broadcast_counter``.
* Case files in ``dv/tests/cases/``, among them every counterexample of the protocol models.

Planned cases
-------------

These cases are in the plan and not yet written, mostly because the maintenance engine is not built.

* Host removal while the host holds dirty lines, owes snoop responses, owes a CompAck and has promised snoop data, with requests queued at every point, then re-enable.
* A flush range that starts while a directory eviction's dirty data is still on its way, checking that memory holds it when the flush completes.
* An invalidate range under heavy traffic into full directory sets, checking progress.
* A check, on every cycle, that every host holding a line is named by the directory, by an active tracker's targets, or by a broadcast entry.
