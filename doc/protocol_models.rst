Protocol models
===============

We model-check the coherence protocol and the slice pipeline with two Murphi
models in ``dv/murphi``. ``make model`` builds them with rumur into
``build/murphi`` and runs them outside CI. It fails if rumur is missing, if a
model reports an error, or if a run does not complete within five minutes.

Message model
-------------

``protocol.m`` holds three hosts, one home with two pointers per directory
entry (one in the run ``protocol_one_pointer``), and two line addresses. The directory has a single way for the two
addresses, so a read of one line evicts the other line's entry whenever that
entry exists. Data takes two values, and a ghost value per line follows the
last write in coherence order.

Each host keeps per line a cache state (I, S, UC, UD), its data, a writeback
buffer and its outstanding request. A host reads, takes ownership, writes with
WriteNoSnoop, writes back, sends CleanEvict, drops clean lines silently and
stores into UC and UD lines. Snoops wait in their channel until the host
answers them from its current state.

Every channel holds one message per host and line. The model delivers messages
in any order, within a channel as well as across channels, so it assumes no
channel ordering at all. A message that the receiving state does not expect
is an error.

The home keeps one chain per line in arrival order and runs the first pass of
a chain head as soon as it becomes head. The pass writes the directory before
any snoop leaves. Trackers count snoop responses, take snoop data before or
after its response, write dirty snoop data into the home copy before they
complete, run the overflow probe, and decide WriteGrant or WbCancel from the
directory. A WriteNoSnoop holds its WriteGrant until its snoop phase has
ended. The eviction tracker is ordered on its victim line and joins the
tail of the victim's chain when that chain is active.

With ``NO_ALLOCATE`` set, the home keeps its cache copy and memory apart. A
read or WriteBack that misses either allocates, or finds no allowed way and
allocates nothing for the rest of its life, as a class mask or a set of
pending ways would make it. The host chooses which when it sends the request,
so every mix of the two is explored. An allocating read is filled from memory,
and a read that allocates nothing is answered from memory. Dirty snoop data
for a request that allocated nothing is forwarded to the requester and written
around to memory before the tracker completes, and WriteBack and WriteNoSnoop
data that miss are written around. Memory keeps one write per line in flight,
which a rule completes at any time, and a read or write of the line waits for
it. The cache can also evict a line that no tracker holds, which writes the
line back. ``WRITE_AROUND`` false drops the write-around of dirty snoop data,
to show that the check finds the fault that the rule prevents.

With ``PREFETCH`` set, the home also fills lines by prefetches, and the cache
and memory are held apart as above, with every line starting in memory only.
A prefetch is ordered on its line like a request. It is taken only when no
tracker is ordered on the line, because one that finds another tracker is
dropped and changes nothing. Its pass drops it when the line is cached or the
directory entry is exclusive. Otherwise its memory read is in flight, and it
stays at the head of the line's chain, so a request or a directory eviction
that arrives meanwhile chains behind it. A read at the head of that chain may instead take the prefetch over, as the slice does when the fill has not arrived: the prefetch leaves the chain, and the read runs its first pass at once and allocates the way, with the fill it would have sent. The model reads memory when a fill arrives, so the takeover reaches exactly the states that a poisoned prefetch fill followed by the read's own miss reaches, and both prefetch runs found the same state counts with the rule as without it. The read waits for a pending write of
the line and then either installs the line as prefetched or, standing for a
poisoned fill, installs nothing. The prefetch never touches the directory and
sends nothing to a host. A read hit turns a prefetched line into an ordinary
one, as does any write of the home copy. A prefetched line is evicted without
a write to memory, and the other cached lines are written back as before.
``PREFETCH_TRACKERS`` (1 in both runs) limits the prefetches in flight.

To keep the state count down, the prefetch runs leave memory undefined while
the cache holds an ordinary copy of the line or a write of the line is
pending, since nothing reads it then. The other runs keep memory defined and
their earlier state counts.

We check these properties:

* single writer, counting read data in flight as held;
* every host that may hold a line is named by the entry, by the active
  tracker's snoop targets, probe requester or granted writeback, or the entry
  is in broadcast mode;
* every cached copy, writeback buffer and read data in flight holds the ghost
  value, the home holds the ghost value at every read and every WriteGrant,
  and writeback data and merged writes leave the home with the ghost value;
* a prefetched line is cached, has no write pending, and holds both the
  memory value and the ghost value;
* from every state, every host's request can complete and every chain can
  drain (rumur ``liveness``), and no state is stuck (rumur deadlock check).

Pipeline model
--------------

``pipeline.m`` steps one slice cycle by cycle through P0 to P6 for one cache
set and one directory set of two ways each, with three line addresses, two
request trackers, one eviction tracker and one maintenance tracker. Within a
cycle at most one outside event happens: a request leaves the router, the
walker starts a maintenance action, memory returns fill data, or a tracker
completes. The clock edge then moves every stage at once, from the values of
the cycle before it.

The model holds these parts of the slice design:

* P0 arbitration among woken and continuing trackers, the maintenance
  tracker and the oldest new request, and the set conflict against P1 to P3;
* the new request stage in front of P0, which a new request skips only when
  the stage and P1 to P3 are empty;
* the P2 ordering compare, tail join, in-order wake and the completion
  hand-off when the tail completes at the same edge;
* recorded directory ways handed from head to successor, victim choice among
  unrecorded ways by a rotating pointer, and the eviction tracker that joins
  the chosen way's chain when every way is recorded;
* pending fill ways, victim choice that skips them, reads served without
  allocating when every way is pending, and the bank write queue that writes
  a fill in a cycle when P5 is idle;
* the three tracker pools, and requests that wait for a free eviction tracker
  and are woken in order.

We check that same-address requests complete in arrival order, that a woken
tracker was waiting, that a waiting tracker has a predecessor, that each
address has one chain head and one tail, that no two ways of the set hold one
address, that a recorded way and a pending way hold their tracker's address,
that no array read is in flight across a write to its set, and that a hit
never reads a way whose fill is still queued. Every tracker can always return
to free (``liveness``).

Runs
----

``make model`` runs eight configurations. All but ``protocol`` and
``pipeline`` change constants of the same files.

.. list-table::
   :header-rows: 1

   * - run
     - configuration
     - states
     - time
   * - protocol
     - three hosts, two lines, one request in flight, ReadShared, ReadOwn,
       WriteBack, CleanEvict, silent drops and stores
     - 512,259
     - 65 s
   * - protocol_one_line
     - three hosts, one line, three requests in flight, every request type
     - 33,749
     - 3 s
   * - protocol_one_pointer
     - as protocol, with one pointer per entry, so an owner and a reader
       never both fit
     - 142,281
     - 17 s
   * - protocol_no_allocate
     - three hosts, one line, two requests in flight, every request type,
       requests that allocate or not, cache evictions and memory writes in
       flight
     - 447,821
     - 46 s
   * - protocol_prefetch
     - two hosts, two lines, two pointers, one request in flight, every
       request type, prefetches, cache evictions and memory writes in flight
     - 1,025,205
     - 77 s
   * - protocol_prefetch_one_line
     - three hosts, one line, three requests in flight, every request type,
       requests that allocate or not, prefetches, cache evictions and memory
       writes in flight
     - 425,489
     - 36 s
   * - pipeline
     - two ways, three addresses, two request trackers, requests that read
       and requests that free the entry
     - 314,512
     - 8 s
   * - pipeline_one_way
     - one way, three addresses, two request trackers and the maintenance
       tracker, so every way is recorded
     - 343,746
     - 8 s

The times are wall clock from one ``make model`` on a shared eight-core
machine with other jobs running, on the tree that added the prefetch runs.
Every run passed, and the six earlier runs reached the same state counts as
before. This table gave 273,492 and 306,292 states for the two
pipeline runs before. The pipeline model is unchanged on this tree, and we
did not trace which earlier tree gave those counts. The protocol runs other than
``protocol_no_allocate`` leave ``NO_ALLOCATE`` false and reach the same
state counts as before.

Rules for the design
--------------------

The models hold these rules, and the design must follow them. Rules 1 and 4
restate the interface specification, section Flows. The others settle points
that the specification leaves open.

#. ReadShared always grants SC. A ReadShared that finds no entry, or finds
   the requester as the only holder, writes the entry as shared with the
   requester's pointer alone. The model takes a ReadShared from the named
   exclusive owner the same way. Any read whose requester is the named owner
   sends no snoop, since that host has dropped its copy.
#. A ReadShared that finds another host as exclusive owner sends it SnpData,
   and the first pass writes the entry as shared by the owner and the
   requester. An owner that answers I stays as a stale pointer. The grant is
   SC and leaves after the snoop phase. With one pointer the owner and the
   requester do not both fit, so the owner gets SnpInv and the entry names
   the requester alone.
#. ReadOwn grants UC after every other named holder has answered. A ReadOnce
   that finds an exclusive owner turns the entry into shared with the owner.
#. WriteNoSnoop sends SnpInv to every holder, the requester included, and
   frees the entry in its first pass. WriteGrant leaves only when every
   snoop response has arrived and any dirty snoop data is in the home copy.
   The write data is then applied under its byte mask, and the entry stays
   in I.
#. Data from a host carries its kind (write data or snoop data). Since
   WriteGrant waits for the snoop phase, one tracker never has both in
   flight.
#. Snoop data can arrive before its SnpResp. The tracker keeps it in the line
   buffer and matches it when the response arrives.
#. A host with the line in its writeback buffer answers any snoop with the
   data and final state I. It then gets WbCancel. WriteGrant to such a host,
   and WbCancel to a host whose buffer still holds the data, are errors.
#. A granted WriteBack names its requester until the data arrives, and the
   directory invariant counts it.
#. CleanEvict from a host that is not named changes nothing. From the
   exclusive owner or the last sharer, it frees the entry.
#. No message needs ordering within its channel. At most one message of each
   kind is in flight per host, line and channel.
#. A way chosen for an eviction that joins a chain is held for the victim
   address until the eviction tracker reaches the head. Only a request for
   the victim address may allocate it in the meantime. The eviction tracker
   then evicts whatever entry the victim address holds in that way and writes
   the way reserved for its waiting request.
#. The request woken by an eviction tracker records the reserved way from
   that edge on, so no victim choice can take it before its pass.
#. A tracker that receives the completion hand-off also receives the
   completing tracker's recorded way.
#. A tracker with a fill completes only after the bank write queue has
   written the fill and cleared its pending way.
#. A request whose first pass allocates nothing allocates nothing later.
   Dirty snoop data that reaches its tracker is forwarded to the requester
   and written around to memory, and the tracker stays ordered on the line
   until the write is in the pending-write table. A later read of the line
   then waits for the write response.
#. A prefetch whose pass fills the line stays ordered on the line until the
   fill is written or found poisoned. Requests and directory evictions of
   the line chain behind it, and the first of them runs its pass after that.
#. A prefetch's memory read waits for a pending write of the line, like a
   demand read, rather than dropping the prefetch.
#. A read hit on a prefetched line writes it clean. A write of the line's
   home copy (WriteBack data, a WriteNoSnoop merge or dirty snoop data)
   makes it an ordinary line, and a CleanEvict or a directory eviction that
   brings back no data leaves it prefetched. A prefetched line is evicted
   without a write to memory.

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - case
     - fix
     - test
   * - A request ordered on line Y records the only free way. A WriteBack of
       Y chains behind it, and a read of X finds every way recorded, so its
       eviction tracker joins Y's chain. The WriteBack frees Y's entry, a
       read of Z takes the free way, and the eviction tracker then writes the
       way reserved for X over Z's entry. Z's sharers are no longer named.
     - rule 11
     - ``dir_evict_held_way.case``

Both design rules under check in ``pipeline.m`` can be turned off by
constants. With ``EVICTION_HOLDS_WAY`` false the one-way run finds the case
above in 55,233 states. With ``COMPLETION_HANDOFF`` false the two-way run finds
the tracker that chains behind a completing tail and is never woken (8,845
states). We also ran ``protocol_one_line`` once with the home left stale after
ReadOwn snoop data, and it reported a stale read after 4,475 states. With
WriteNoSnoop leaving its requester unsnooped, the same run reported a lost
write at WriteGrant after 464 states. These runs are not part of
``make model``.

``fill_then_hit.case`` drives the read that follows a miss at every small
distance, for rule 14.

We also ran the two prefetch runs, single-threaded, with a prefetch that
fills in spite of an exclusive entry, and with a prefetch that fills beside a
tracker ordered on its line. Every one reported the prefetched line invariant.
Without the exclusive check, a host takes the line by ReadOwn, stores into
it, and the prefetch fills the old value (8 rules and 14,020 states in
``protocol_prefetch``, 6 rules and 7,520 states in
``protocol_prefetch_one_line``). The unordered prefetch fills the old value
while the owner is being snooped. In ``protocol_prefetch`` a read of the
other line evicts the owner's directory entry and the prefetch fills beside
the eviction tracker (8 rules, 15,403 states). In
``protocol_prefetch_one_line`` a ReadShared has turned the entry shared and
waits for the owner's snoop data (6 rules, 8,090 states). With the invariant
removed, neither fault led to a stale read in either run. Every dirty owner's data reaches the home before
the home copy is read again, and the model's home writes into the cache
whenever the line is cached at that moment, even for a request whose pass
missed. These runs are not part of ``make model``.

With ``WRITE_AROUND`` false, ``protocol_no_allocate`` should report a stale
read. Host A takes the line by a ReadOwn that allocates nothing and stores
into it. Host B's ReadShared, which also allocates nothing, snoops A, which
returns the data and keeps the line in S. The data reaches B, memory keeps
the old value, and host C's next read returns it. The run with that one
constant changed reports this stale read after 9,589 states. It is not part
of ``make model``, and the top-level test ``wp1_no_allocate_dirty_snoop``
drives the same case.

What the models leave out
-------------------------

The message model:

* runs two lines with one request in flight in the whole system, and covers
  ReadOnce, WriteNoSnoop and three requests in flight only on one line;
* lets a host keep only one request outstanding at a time, and accepts at
  most three requests into one chain;
* merges the home cache and memory into one value per line, with no memory
  ports, no poison and no errors;
* leaves out host removal, maintenance, and pointer counts other than one
  and two, so the owner-to-reader handoff is checked with SnpInv at one
  pointer and with SnpData at two, never with three or more pointers;
* checks the no-allocate outcome on one line only, with the allocation of
  each request chosen freely rather than from classes and masks, and leaves
  out bandwidth regulation;
* with ``NO_ALLOCATE``, evicts only lines that no tracker holds, writes an
  eviction tracker's dirty data around whenever the line is not cached, and
  answers an overflow probe's read after the probe when it must read memory;
* checks prefetches at two lines with two hosts only, because three hosts at
  two lines did not complete within five minutes and had passed five
  million states, and checks them beside requests that allocate nothing
  only on one line;
* holds one prefetch in flight at a time, and leaves out the prefetch's
  drops at the router, for the slice budget, at the P0 age limit, for an
  empty class mask or pending ways, and on ECC replay, since each leaves the
  model's state as a prefetch that never arrived would;
* leaves out failed writes, so the drop of a prefetch on a line held failed
  is not checked, and lets a poisoned fill stand for every fill that installs
  nothing.

The pipeline model:

* does not finish within five minutes with three request trackers, so the
  every-way-recorded case is reached only with one directory way;
* holds one set, so the bank conflict is covered by the set conflict and
  never checked alone;
* holds one new request in the new request stage, where the design holds
  two, and leaves the second in the queue;
* allows one outside event per cycle, so two trackers never complete at the
  same edge;
* leaves out continuation passes for dirty snoop data and probe results, ECC
  replay, the victim buffer, the miss and snoop job queues and the line
  buffer ports;
* chooses the directory victim by the rotating pointer alone, without the
  order by entry state.
