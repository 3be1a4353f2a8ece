The registers sit behind an APB4 slave on the block clock. Every register is 32 bits wide at a word-aligned byte address in a 12-bit space. The slave adds no wait states: ``s_apb_pready`` is high in every cycle except while ``rst`` is high, so a transfer started in the first cycle after reset completes normally.

A read returns the register value as it stood in the setup phase of the transfer. A write takes effect at the clock edge that ends its access phase, so a read whose setup phase follows that edge sees the new value. Byte lanes not set in ``s_apb_pstrb`` leave their bits of a read-write register unchanged, and on a command or clear register they count as zero. ``s_apb_pprot`` is not decoded.

An access to an address that is not in the map below, including any address whose two low bits are not zero, completes with ``s_apb_pslverr`` high. It returns zero and changes nothing. A write to a read-only register, or a read of a write-only one, is not an error. The write has no effect and the read returns zero.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 26 8 16 40

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x444D5343
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010200
     - register map version
   * - 0x008
     - ``PARAM0``
     - RO
     - build
     - host, pointer, slice and memory port counts
   * - 0x00C
     - ``PARAM1``
     - RO
     - build
     - cache and directory geometry
   * - 0x010
     - ``PARAM2``
     - RO
     - build
     - tracker pool sizes
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - initialization and maintenance state
   * - 0x018
     - ``PARAM3``
     - RO
     - build
     - class count and prefetch sizes
   * - 0x020
     - ``HOST_ENABLE_LO``
     - RW
     - one per host
     - enable of hosts 31 to 0
   * - 0x024
     - ``HOST_ENABLE_HI``
     - RW
     - one per host
     - enable of hosts 63 to 32
   * - 0x028
     - ``SCRUB_INTERVAL``
     - RW
     - 0
     - directory scrub interval
   * - 0x030
     - ``MAINT_CMD``
     - WO
     - none
     - starts a maintenance command
   * - 0x034
     - ``MAINT_START_LO``
     - RW
     - 0
     - first line address, bits 31 to 0
   * - 0x038
     - ``MAINT_START_HI``
     - RW
     - 0
     - first line address, bits 41 to 32
   * - 0x03C
     - ``MAINT_END_LO``
     - RW
     - 0
     - last line address, bits 31 to 0
   * - 0x040
     - ``MAINT_END_HI``
     - RW
     - 0
     - last line address, bits 41 to 32
   * - 0x044
     - ``MAINT_STATUS``
     - RO
     - 0
     - maintenance progress and result
   * - 0x050
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt causes
   * - 0x054
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt enables
   * - 0x060
     - ``ERR_FIRST_INFO``
     - RO
     - 0
     - first logged error, type, source, way and set
   * - 0x064
     - ``ERR_FIRST_ADDR_LO``
     - RO
     - 0
     - first logged error, line address bits 31 to 0
   * - 0x068
     - ``ERR_FIRST_ADDR_HI``
     - RO
     - 0
     - first logged error, line address bits 41 to 32
   * - 0x06C
     - ``ERR_FIRST_SYNDROME``
     - RO
     - 0
     - first logged error, syndrome
   * - 0x070 to 0x07C
     - ``ERR_LAST_*``
     - RO
     - 0
     - last logged error, same layout as the first
   * - 0x080
     - ``ERR_COUNT_CORRECTED``
     - RO
     - 0
     - corrected errors
   * - 0x084
     - ``ERR_COUNT_UNCORRECTED``
     - RO
     - 0
     - uncorrectable and fatal errors
   * - 0x088
     - ``ERR_COUNT_OTHER``
     - RO
     - 0
     - memory, protocol and unknown errors
   * - 0x08C
     - ``ERR_CONTROL``
     - WO
     - none
     - clears the error log
   * - 0x100 to 0x134
     - counters
     - RO
     - 0
     - seven 48-bit event counters, low word then high word
   * - 0x140
     - ``COUNTER_CONTROL``
     - WO
     - none
     - clears the event counters, the class line counters and the prefetch counters
   * - 0x200 to 0x21C
     - ``HOST_CLASS0`` to ``HOST_CLASS7``
     - RW
     - host index mod ``CLASSES`` below ``HOSTS``, else 0
     - class of each host, eight hosts a word
   * - 0x240 to 0x27C
     - ``CLASS_WAY_MASK0`` to ``CLASS_WAY_MASK15``
     - RW
     - every way below ``CLASSES``, else 0
     - cache way mask of each class
   * - 0x280 to 0x2BC
     - ``CLASS_BW0`` to ``CLASS_BW15``
     - RW
     - 0x00400400 below ``CLASSES``, else 0
     - bandwidth limit of each class
   * - 0x300 to 0x37C
     - ``CLASS_LINES``
     - RO
     - 0
     - sixteen 48-bit counts of charged memory lines, low word then high word
   * - 0x380 to 0x3C4
     - prefetch counters
     - RO
     - 0
     - nine 48-bit prefetch counters, low word then high word
   * - 0x3D0
     - ``PREFETCH_ENABLE_LO``
     - RW
     - 0
     - prefetch enable of hosts 31 to 0
   * - 0x3D4
     - ``PREFETCH_ENABLE_HI``
     - RW
     - 0
     - prefetch enable of hosts 63 to 32
   * - 0x3D8
     - ``PREFETCH_CONFIG``
     - RW
     - 0x00100400
     - prefetch region, degree and distance

Identification and parameters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ID`` and ``VERSION`` are constants. The parameter registers report the build, so software can size its tables without knowing which configuration it runs on.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - register
     - bits
     - field
   * - ``PARAM0``
     - 7:0
     - ``HOSTS``
   * -
     - 15:8
     - ``POINTERS`` per directory entry
   * -
     - 23:16
     - ``SLICES``
   * -
     - 31:24
     - ``MEM_PORTS``
   * - ``PARAM1``
     - 7:0
     - ``CACHE_WAYS``
   * -
     - 15:8
     - ``DIR_WAYS``
   * -
     - 23:16
     - log2 of ``CACHE_SETS``
   * -
     - 31:24
     - log2 of ``DIR_SETS``
   * - ``PARAM2``
     - 15:0
     - ``TRACKERS`` per slice, all pools
   * -
     - 23:16
     - ``EVICT_TRACKERS``
   * -
     - 31:24
     - ``MAINT_TRACKERS``
   * - ``PARAM3``
     - 7:0
     - ``CLASSES``
   * -
     - 15:8
     - ``PREFETCH_STREAMS`` per host port, 0 when the build has no detector
   * -
     - 23:16
     - ``PREFETCH_TRACKERS`` per slice, as built
   * -
     - 31:24
     - zero
   * - ``STATUS``
     - 0
     - init done, every slice has cleared its tag and directory arrays
   * -
     - 1
     - maintenance busy, the same bit as ``MAINT_STATUS`` bit 0

Configuration
~~~~~~~~~~~~~

``HOST_ENABLE_LO`` and ``HOST_ENABLE_HI`` hold one enable bit per host, host ``h`` at bit ``h`` of the 64-bit pair. Bits of hosts that the build does not have read as zero and ignore writes. Every existing host is enabled after reset.

A bit is cleared only by the remove host command, and writing zero to it changes nothing. Writing one sets it again once the host's removal has ended. A write of one while the removal is still running leaves the bit clear. A broadcast snoop goes only to enabled hosts.

``SCRUB_INTERVAL`` sets the period of the background directory scrub in units of 1,024 cycles. Zero turns the background scrub off. A scrub can still be started by command.

Maintenance
~~~~~~~~~~~

A write to ``MAINT_CMD`` starts a command on the line address range set in ``MAINT_START`` and ``MAINT_END``. Both ends are inclusive.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - register
     - bits
     - field
   * - ``MAINT_CMD``
     - 2:0
     - opcode: 1 flush range, 2 invalidate range, 3 directory scrub, 4 remove host, 5 release failed writes
   * -
     - 13:8
     - host, for remove host
   * - ``MAINT_STATUS``
     - 0
     - busy
   * -
     - 1
     - done since the last accepted command
   * -
     - 2
     - a write error was met by the last command
   * -
     - 31:3
     - zero

A command is refused while a command is busy, and so is an opcode of 0, 6 or 7 or the removal of a host that the build does not have. A refused command changes nothing and is logged as a host protocol error from the register interface (see below). An accepted command clears the done and write error bits. The unit is busy from the edge that accepts the command until the maintenance engine reports it finished, and done and write error are set in the cycle it ends. Bits of ``MAINT_CMD`` outside the opcode and host fields are ignored. The host field is ignored by every command but remove host.

The background directory scrub is not a command. It never shows as busy, never refuses a command and never sets done or the done interrupt.

The register block passes an accepted command to the maintenance engine as a one-cycle ``maint_start`` pulse in the cycle after the access phase, with ``maint_op``, ``maint_host``, ``maint_start_la`` and ``maint_end_la``. The engine samples them with the pulse. The engine returns ``maint_busy`` while it works and a one-cycle ``maint_done`` at the end, with ``maint_error`` high in that cycle if a write failed. It also returns ``maint_fence``, one bit per host, which clears the host's enable bit and holds it clear while it is high.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` collects interrupt causes. A bit is set by its cause and stays set until software writes a one to it. No cause is lost to a clear. If a cause arrives in the same cycle as the write that clears its bit, the bit stays set, and a clear of the error log changes no bit of ``IRQ_STATUS``. ``IRQ_ENABLE`` has the same layout and resets to zero. The ``irq`` output is a register that is high while any bit is set in both registers.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - bit
     - name
     - set by
   * - 0
     - corrected
     - a slice error of type 1, 2 or 3
   * - 1
     - uncorrectable
     - a slice error of type 5, 6 or 7
   * - 2
     - fatal
     - a slice error of type 4
   * - 3
     - memory
     - a memory port error
   * - 4
     - protocol
     - a host port protocol error, a refused maintenance command, or a slice error of type 10
   * - 5
     - maintenance done
     - the end of an accepted maintenance command, not of a background scrub
   * - 6
     - log overflow
     - an error that sets the log overflow condition

Error log
~~~~~~~~~

The log keeps a record of the first error since it was last cleared, a record of the most recent error, and three counts. It takes errors from three kinds of source. Each slice reports tag, directory and data errors, each memory port reports failed reads and writes with their line address, and each host port reports protocol errors. Refused maintenance commands are logged as protocol errors of the register interface.

.. list-table::
   :header-rows: 1
   :widths: 10 48 14 28

   * - type
     - meaning
     - class
     - counted in
   * - 1
     - tag corrected
     - corrected
     - ``ERR_COUNT_CORRECTED``
   * - 2
     - directory corrected
     - corrected
     - ``ERR_COUNT_CORRECTED``
   * - 3
     - data corrected
     - corrected
     - ``ERR_COUNT_CORRECTED``
   * - 4
     - tag address uncorrectable
     - fatal
     - ``ERR_COUNT_UNCORRECTED``
   * - 5
     - tag or directory state uncorrectable
     - uncorrectable
     - ``ERR_COUNT_UNCORRECTED``
   * - 6
     - data uncorrectable on a clean line
     - uncorrectable
     - ``ERR_COUNT_UNCORRECTED``
   * - 7
     - data uncorrectable on a dirty line
     - uncorrectable
     - ``ERR_COUNT_UNCORRECTED``
   * - 8
     - memory read error
     - memory
     - ``ERR_COUNT_OTHER``
   * - 9
     - memory write error
     - memory
     - ``ERR_COUNT_OTHER``
   * - 10
     - host protocol error
     - protocol
     - ``ERR_COUNT_OTHER``

Memory errors are reported by the memory ports only, so each is logged and counted once. A slice reports on three channels, each with its own record in every cycle: the data error that one pass finds as it reads the data array, the tag or directory error that another pass finds in its tag and directory rows, and a protocol error. A slice reporting type 0, 8, 9 or 11 to 15 is logged as it is and counted as other. The protocol errors that one slice finds in one cycle (a CompAck, a snoop response and a data beat) share the protocol channel's record. It holds the line of the first of them in that order and their number, 1 to 3, in its syndrome, and each of them is counted. A host port likewise finds at most one error a cycle on each of its request, response and data queues, and one for messages sent without a credit, however many channels carry them. The errors of one cycle share one record, which holds the lowest of their causes in syndrome bits 3:0 and their number, 1 to 4, in bits 6:4, and each of them is counted. Its line address is that of the illegal request when the cause is 1, and zero otherwise. An empty record reads as zero.

Each record holds an info word, a line address and a syndrome. What the fields hold depends on the source.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 20 18 18

   * - source
     - type (3:0)
     - source (7:4)
     - set (31:16)
     - way (11:8)
     - address, syndrome
   * - slice
     - as reported
     - slice
     - set
     - way
     - as reported
   * - memory port
     - 8 or 9, with the prefetch flag in bit 12
     - port
     - 0
     - 0
     - line address, 0
   * - host port
     - 10
     - 0
     - host
     - 0
     - as reported, the lowest cause in syndrome bits 3:0 and the number of errors in bits 6:4
   * - register interface
     - 10
     - 0
     - 0xFFFF
     - 0
     - 0, 0

The syndrome of a tag, directory or data record is that of the SECDED code that found the error, zero-extended to 8 bits: the check bits read XOR the check bits computed from the data read. A code over k data bits is a Hsiao code with r + 1 check bits, where r is the smallest value with 2^r >= k + r + 1. Check bit j has the column with only bit j set, and data bit i has the i-th column of odd weight 3 or more, taken in order of weight and then of value. A single flipped bit therefore gives its own column as the syndrome.

.. list-table::
   :header-rows: 1

   * - code
     - data bits, from bit 0
   * - tag address
     - the cache tag ``{la[41:S+C], la[K-1:0]}`` of the interface specification (Sets and tags), without the slice bits when the slice count is a power of two
   * - tag state
     - the 2-bit line state
   * - directory tag
     - the directory tag, formed in the same way with the directory set width
   * - directory payload
     - the 2-bit state, then the pointers
   * - data word
     - the 64 data bits, then the poison bit

A tag or directory record carries the syndrome of the entry named by its set and way, with the syndromes of the entry's two codes ORed. A data record carries the syndrome of the lowest word with an error that the record reports.

Errors that a directory scrub finds are reported by the slice like errors found by a request, with the set and way of the entry. A type 5 record from a scrub carries the entry's line address and the syndrome of its state code, and a type 2 record the syndrome of the code that was corrected. A memory write error during a flush or invalidate is logged as type 9 like any other. Poisoning a line for a removed host is not logged.

Bit 12 of the info word is the prefetch flag. The memory port sets it in a type 8 record whose read was issued for a prefetch, and it reads as zero in every other record. Bits 15:13 read as zero. The line address is split over ``ADDR_LO`` (bits 31 to 0) and ``ADDR_HI`` (bits 41 to 32 in bits 9:0). The syndrome is in bits 7:0.

Several errors can arrive in one cycle (see Timing of the log and counters for the cycle of each source). They are ordered by source:

- slices in index order, and within one slice the data error, then the tag or directory error, then the protocol error;
- then memory ports in index order, with the read error of a port before its write error;
- then host ports in index order;
- then the register interface.

The first record takes the earliest error in that order if it is empty, and holds it until the log is cleared. The last record takes the latest error of every cycle that has one. Every error is counted in its class, however many arrive in one cycle.

For example, if slice 0 reports a corrected data word and a dropped address tag in the same cycle as slice 1 reports an uncorrectable dirty word, an empty first record takes the corrected data word and the last record takes slice 1's error. ``ERR_COUNT_CORRECTED`` grows by 1 and ``ERR_COUNT_UNCORRECTED`` by 2.

The overflow condition marks that the log has missed detail on a serious error. It is set by the second uncorrectable or fatal error (types 4 to 7) since the log was cleared, whether the two arrive in one cycle, from one slice or several, or apart. Every uncorrectable or fatal error after the first also sets ``IRQ_STATUS`` bit 6, which is where software sees the condition.

The counts saturate at 0xFFFFFFFF. Writing one to ``ERR_CONTROL`` bit 0 (with byte lane 0 strobed) clears both records, the three counts and the overflow condition. It does not change ``IRQ_STATUS``, and an error that the clear drops from the log still sets its interrupt bits. This holds for bit 6 as well. A second uncorrectable or fatal error that arrives in the cycle before the access phase of the clearing write sets bit 6, although the clear drops it from the counts and leaves the overflow condition clear.

Event counters
~~~~~~~~~~~~~~

Seven 48-bit counters add up events from all slices. Several slices can report in one cycle, and the snoop counters take a count per slice per cycle, so a counter can grow by more than one per cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 14 26 46

   * - low word
     - high word
     - name
     - counts
   * - 0x100
     - 0x104
     - ``HITS``
     - ReadShared, ReadOwn and ReadOnce that hit the cache
   * - 0x108
     - 0x10C
     - ``MISSES``
     - ReadShared, ReadOwn and ReadOnce that missed the cache, a read that takes a prefetch over included
   * - 0x110
     - 0x114
     - ``BROADCAST_SNOOPS``
     - snoops sent in broadcast mode
   * - 0x118
     - 0x11C
     - ``BACK_INVALIDATIONS``
     - snoops sent by directory evictions
   * - 0x120
     - 0x124
     - ``SNOOPS``
     - every snoop that a slice sends, also one that a fenced port answers itself
   * - 0x128
     - 0x12C
     - ``EVICTIONS``
     - cache lines evicted
   * - 0x130
     - 0x134
     - ``POISONED_READS``
     - lines of read data with any word poisoned, as the slices send them, also those that a fenced port drops

A low word holds counter bits 31 to 0. Reading it also copies bits 47 to 32 of the same sample into a shadow register of that counter, and a read of the high word returns the shadow in bits 15:0. Software reads the low word first and then the high word to get a consistent 48-bit value. A high word read without a low word read before it returns the shadow of the last low word read, or zero after reset. The counters wrap at 2^48. Writing one to ``COUNTER_CONTROL`` bit 0 (with byte lane 0 strobed) clears all seven counters, the ``CLASS_LINES`` counts and the nine prefetch counters.

Classes
~~~~~~~

The class registers hold the class of each host, and the way mask, bandwidth limit and charged-line count of each class. Their behaviour is described in the interface specification (Classes, Way partitioning and Bandwidth regulation). Every address of the four ranges is in the map at every build, so an access to any of them completes without ``s_apb_pslverr``. Registers and fields of classes at or above ``CLASSES``, and of hosts at or above ``HOSTS``, read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - register
     - bits
     - field
   * - ``HOST_CLASS`` word w (0x200 + 4 x w)
     - 4i+3:4i
     - class of host 8w + i, for i from 0 to 7
   * - ``CLASS_WAY_MASK`` of class c (0x240 + 4 x c)
     - ``CACHE_WAYS``-1:0
     - one bit per cache way, set where the class may allocate
   * -
     - 31:``CACHE_WAYS``
     - zero
   * - ``CLASS_BW`` of class c (0x280 + 4 x c)
     - 10:0
     - ``RATE``, lines per 1,024 cycles, 1 to 1,024
   * -
     - 15:11
     - zero
   * -
     - 27:16
     - ``BURST``, lines, 0 to 4,095
   * -
     - 30:28
     - zero
   * -
     - 31
     - ``ENABLE``
   * - ``CLASS_LINES`` low word of class c (0x300 + 8 x c)
     - 31:0
     - bits 31 to 0 of the count
   * - ``CLASS_LINES`` high word of class c (0x304 + 8 x c)
     - 15:0
     - bits 47 to 32 of the count, from the shadow

A ``HOST_CLASS`` field resets to its host index modulo ``CLASSES``. A write changes a field only when the field's byte lane is strobed and the value written is below ``CLASSES``. Any other field keeps its value, so a write of an out-of-range value to one field does not stop the other fields of the word from changing. With one class, every field holds 0 and every write leaves it there.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - build
     - ``HOST_CLASS0``
     - ``HOST_CLASS1``
     - ``HOST_CLASS2`` to ``7``
   * - large
     - 0x76543210
     - 0xFEDCBA98
     - 0
   * - small and layout
     - 0x00003210
     - 0
     - 0
   * - 64 hosts (``WIDE``)
     - 0x76543210
     - 0xFEDCBA98
     - as words 0 and 1, alternating
   * - full map
     - 0x76543210
     - 0
     - 0
   * - one slice
     - 0
     - 0
     - 0
   * - sixteen slices
     - 0x00210210
     - 0
     - 0
   * - twelve cache ways
     - 0x32103210
     - 0
     - 0

A ``CLASS_WAY_MASK`` of a class below ``CLASSES`` resets to every way of the build (0x0000FFFF on the large build, 0x000000FF on the small build). Byte lanes apply as for any read-write register. The mask may be written to any value, empty included.

``CLASS_BW`` of a class below ``CLASSES`` resets to 0x00400400, which is disabled with a burst of 64 lines and a rate of 1,024. A write forms each field from its strobed bytes and the old value of its other bytes. A ``RATE`` of 0 is then stored as 1, and a ``RATE`` above 1,024 is stored as 1,024. A read returns the stored value.

``CLASS_LINES`` counts every memory line charged to the class, whether the class is enabled or not. The counts are read like the event counters. A read of a low word copies bits 47 to 32 of the same sample into a shadow register of that count, which a read of its high word returns. The counts wrap at 2^48, and writing ``COUNTER_CONTROL`` clears them with the event counters.

Prefetch
~~~~~~~~

These registers control the stride prefetcher and count what becomes of its prefetches. Their behaviour is described in the interface specification (Prefetch). Every address below is in the map at every build, also a build with no detector.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - register
     - bits
     - field
   * - ``PREFETCH_ENABLE_LO``
     - 31:0
     - prefetch enable of hosts 31 to 0, host h at bit h
   * - ``PREFETCH_ENABLE_HI``
     - 31:0
     - prefetch enable of hosts 63 to 32, host h at bit h - 32
   * - ``PREFETCH_CONFIG``
     - 3:0
     - ``REGION``, region of 4 KiB << code, 0 to 9 (2 MiB)
   * -
     - 7:4
     - zero
   * -
     - 10:8
     - ``DEGREE``, candidates per confirmed access, 1 to 4
   * -
     - 15:11
     - zero
   * -
     - 21:16
     - ``DISTANCE``, strides ahead of the newest access, 1 to 32
   * -
     - 31:22
     - zero

The enable bits reset to zero and may be written either way at any time. Bits of hosts that the build does not have read as zero and ignore writes, and on a build whose ``PREFETCH_STREAMS`` is 0 every bit does. A removal leaves a host's bit as it is, so a host enabled again resumes prefetching if its bit is still set.

``PREFETCH_CONFIG`` resets to 0x00100400, a 4 KiB region, degree 4 and distance 16. A write forms each field from its strobed bytes and the old value of its other bytes, as ``CLASS_BW`` does, and then clamps it. A ``REGION`` above 9 is stored as 9, a ``DEGREE`` of 0 as 1 and above 4 as 4, and a ``DISTANCE`` of 0 as 1 and above 32 as 32. A read returns the stored value. Every write with byte lane 0 strobed counts as a write of ``REGION`` and clears every port's stream table and prefetch queue, even when the value is unchanged.

The prefetch counters are read like the event counters, and ``COUNTER_CONTROL`` clears them with the event counters.

.. list-table::
   :header-rows: 1
   :widths: 14 14 26 46

   * - low word
     - high word
     - name
     - counts
   * - 0x380
     - 0x384
     - ``PF_ISSUED``
     - prefetches taken from the ports by the router
   * - 0x388
     - 0x38C
     - ``PF_DROP_PORT``
     - dropped at a port: queue full, head aged, or cleared
   * - 0x390
     - 0x394
     - ``PF_DROP_ROUTER``
     - dropped from a router prefetch register
   * - 0x398
     - 0x39C
     - ``PF_DROP_SLICE``
     - dropped by a slice for its tracker budget or at P0 for age
   * - 0x3A0
     - 0x3A4
     - ``PF_DROP_ORDER``
     - dropped at P2 behind another tracker on the line, or killed at P1 to P3 by an operation issued to P0
   * - 0x3A8
     - 0x3AC
     - ``PF_DROP_OUTCOME``
     - dropped at P3, or by a poisoned fill
   * - 0x3B0
     - 0x3B4
     - ``PF_FILLED``
     - prefetch fills written into the data array, and prefetches taken over by a read before their fill
   * - 0x3B8
     - 0x3BC
     - ``PF_USEFUL``
     - prefetched lines hit by a host request
   * - 0x3C0
     - 0x3C4
     - ``PF_UNUSED``
     - prefetched lines evicted or invalidated before any hit

Timing of the log and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The log and the counters are pipelined, so a pulse shows in the registers a few cycles after it arrives. The table gives the cycle in which each source's error arrives at the log, counted from the event at the block's ports where there is one. These cycles decide which errors meet in one cycle and are ordered as under Error log, and which errors a clear drops.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - error
     - arrives at the log
   * - slice, data, tag or directory error
     - one cycle after the pass that finds it
   * - slice, protocol error (a CompAck, SnpResp or data beat that its tracker does not expect)
     - two cycles after the message reaches the slice. That is four cycles after the message is valid at its host port when it waits nowhere on the way: the port's queue for its channel is empty, the crossbar takes it at once, and a data beat finds the line buffer's write port free
   * - memory port, read or write error
     - two cycles after the R or B handshake that carried it. When a port takes a failing R and a failing B in the same cycle, one of the two errors arrives a cycle later, and the port alternates which goes first
   * - host port, cause 6, a message sent without a credit
     - one cycle after the message
   * - host port, cause 2, 3, 4 or 5, a response whose home ID names no slice or whose opcode is illegal, a SnpResp for which the port owes no snoop, or a data beat whose home ID names no slice
     - two cycles after the message when the port's queue for its channel is empty, and otherwise one cycle after the message reaches the head of that queue
   * - host port, cause 1, an illegal request opcode
     - one cycle after its Error response enters the port's response queue, so two cycles after the request at the earliest
   * - register interface, a refused command
     - one cycle after the access phase of the write

A host port reports all the errors that it finds in one cycle together, in one report that arrives at the log in the next cycle. The cycles above therefore hold also when several errors of one port meet.

A clear discards from the log every pulse that arrived before the access phase of the clearing write and keeps every pulse from that cycle on. The interrupt causes of the discarded pulses still reach ``IRQ_STATUS``. For ``CLASS_LINES`` a charge arrives in the cycle in which it leaves its slice.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - effect of a pulse in cycle n
     - seen by a read whose setup phase is in cycle
   * - error record, overflow, ``IRQ_STATUS`` bits 0 to 4 and 6
     - n + 2 or later
   * - error counts
     - n + 3 or later
   * - event counters
     - n + 3 or later
   * - ``CLASS_LINES``, from a charge that leaves its slice in cycle n
     - n + 2 or later
   * - prefetch counters, from an event at a port, a router register or a slice in cycle n
     - n + 3 or later
   * - ``IRQ_STATUS`` bit 5 from ``maint_done``
     - n + 1 or later
