Protocol models
===============

The load replay and ordering rules of dvl_trk and dvl_ldal are model-checked in Murphi with rumur. Two models are kept in ``dv/murphi``. The message model (``trk_msg.m``) covers line requests from generation to write-back with every message that can cross another. The pipeline model (``trk_pipe.m``) covers the M1 and M2 match stages clock by clock with the tracker table, the line buffers and the replay ring. ``dv/murphi/run.sh BUILD_DIR`` generates, compiles and runs both verifiers and fails on any error or missing tool. ``make model`` calls it. The models are not part of CI.

Every model has a set of design switches at its top. The committed models have all of them set, which is the design described in the specification. Each counterexample below was found by clearing one switch.

Message model
-------------

The model holds the ops in age order, the replay ring, the tracker table, the memory side of every read ID, the line buffers, the walk slots, a TLB valid bit per page and a version number per memory line. One rule stands for each message or decision:

* issue of a load (its line requests are generated and their slots reserved in the same step) or of the store
* commit of the store, once every older op has completed without a trap
* flush by age, and the flush that follows a trap
* T2 lookup: a hit goes to M1 or parks on the store signature, a miss joins the walk for its page or starts one
* walk response, OK or fault, for any busy walk slot in any order
* entry into M2 from the set of released requests, in any order, and the M2 retry of a held request
* R beat for any read ID in flight, carrying the version the line had at the AR or the current one, optionally with an error
* store write landing in memory (the version is raised), its B response (which marks the trackers of the written line no-merge) and, in a later step, the completion of the store op (which releases the loads parked on it)
* write-back head: drain, fault, end marker, lane write

M1 and M2 are one step in this model. M2 is a single register, so a held request blocks every request behind it. Trackers and buffers are taken lowest index first.

.. list-table:: Message model sizes
   :header-rows: 1

   * - item
     - size
   * - physical lines (one page each)
     - 2
   * - trackers
     - 3
   * - ops
     - 3 (two loads, at most one store, to line 0)
   * - line requests per load
     - 0 (end marker only), 1 or 2
   * - replay slots and line buffers
     - 3
   * - walk slots
     - 2
   * - beats per line
     - 2, the head needs beat 0 only
   * - flushes by age
     - 1, plus the flush after a trap
   * - walk fault responses
     - 1
   * - AXI error beats
     - 1

The data rule is exact program order on one line. The store is the only writer, so a load element of line 0 must read version 1 if an unsquashed store is older than its load, and version 0 otherwise. An older store cannot be squashed while a younger load is live, so the expected version never changes during a run. This covers both directions: a younger load must see the store, and an older load must never see it.

Pipeline model
--------------

One rule is the clock of M1 and M2. In that rule M2 acts on the match result registered in the previous cycle (dead fill, merge, allocate or hold), M1 compares its line with the tracker table as it stands at the start of the cycle and with the request in M2 (bypass), and the table writes of M2 take effect at the clock edge. The environment acts in rules of its own, so each event can fall on either side of a clock edge: an R beat for any tracker in flight (the tracker frees on its last beat), a lane write that consumes the head slot, the load generator reserving a slot, and a no-merge event (a flush or fault cancellation for every line, or a store write response for one line). A request reaches M1 for any reserved slot, in any order, live for either line or dead. M2 holds when it needs a tracker and none is free, when its hit tracker is no-merge, and (design answer to finding 4) when it needs a buffer and none is free.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - item
     - size
   * - physical lines
     - 2
   * - trackers
     - 2
   * - replay slots and line buffers
     - 3, reused round the ring without bound
   * - beats per line
     - 2, the head needs beat 0 only
   * - no-merge events
     - 1, for every line or for one

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - message model
     - pipeline model
   * - no two trackers hold one line
     - invariant
     - invariant, and assertion at allocation
   * - every slot is filled exactly once
     - assertion at every fill
     - assertion at every fill
   * - an R beat arrives only for a busy tracker of its line, into a busy buffer
     - assertion
     - assertion
   * - buffer reference count equals the live slots that name the buffer
     - invariant
     - invariant
   * - a buffer is never reused while a slot references it
     - assertion at allocation
     - assertion at allocation, invariant that a live slot names a busy buffer
   * - nothing is written at or above a fault
     - invariant and assertion
     - not modeled
   * - nothing squashed is written, a squashed store never writes
     - assertions
     - not modeled
   * - a dead fill never reaches the head of a live op
     - error rule
     - not modeled
   * - every element reads the version given by the data rule
     - assertion at every lane write
     - not modeled
   * - no request that entered M1 after a no-merge event merges onto a tracker in flight at that event
     - not needed (M1 and M2 are one step)
     - assertion at merge
   * - progress
     - deadlock detection (see below)
     - liveness: the ring and both stages can always drain

In the message model every rule but the one that fires in a finished state advances a bounded count or a request's stage, so the transition graph has no cycle. A state from which the run cannot finish therefore leads to a state with no enabled rule, which the verifier reports as a deadlock (``--deadlock-detection stuck``). A finished state has every op completed or squashed, the ring empty and M2 empty. The M2 retry rule is enabled only when M2 can act, so a hold that never ends is reported too. The check does fire: without the flush that follows a trap, the model stops in a deadlock (see the decisions below). The liveness check of the pipeline model was likewise run once on a copy whose target state cannot always be reached, and it reported the violation.

Results
-------

Measured by ``make model`` on an 8-thread host.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - trk_msg
     - 2,945,774
     - 9,737,520
     - 22 s
     - no error
   * - trk_pipe
     - 742,980
     - 3,062,784
     - 29 s
     - no error

Counterexamples
---------------

Each finding is one directed test. The first two come from the message model, the last two from the pipeline model.

.. list-table::
   :header-rows: 1

   * - id
     - switch cleared
     - failing case
     - design answer
   * - P1
     - ``SIG_ON_RELEASE``
     - Store S to line X is issued and not yet committed. A younger load L to X misses the TLB and parks on the walk. The walk answers OK and releases L straight to M1, so L allocates, reads X before S writes and writes the old value.
     - A request released by a walk response passes the store signature check before it leaves the park queue, and parks again on a hit.
   * - P2
     - ``NOMERGE_ON_STORE``
     - Load L1 reads beat 0 of X, the head consumes it and L1 completes while beat 1 is still in the memory. Store S to X commits, writes and completes. Younger load L2 to X, parked on the signature until then, is released and merges onto L1's tracker, whose buffer holds beat 0 from before the write.
     - A store write response makes the trackers in flight for the lines it wrote no-merge. M2 holds L2 until the old tracker frees, then allocates. The model was also run with the response marking the other line instead of the written one, and it found the same failure.
   * - P3
     - ``M2_REVALIDATE``
     - Request A to X allocates tracker T0 in M2 while request B to X is in M1, so B registers a hit on T0 through the bypass. A no-merge event marks T0, and both beats of T0 arrive, so T0 frees. In the next cycle B merges onto the idle T0, whose buffer can already be free or given to another read.
     - M2 qualifies its registered hit with the tracker's current valid bit. A hit on a tracker that has freed is treated as a miss and allocates, which is also how a no-merge hold ends.
   * - P4
     - ``HOLD_ON_NO_BUFFER``
     - Slot 1 (line X) is filled first and its data arrives, while slot 0 is still waiting. Slot 0 (line Y) allocates, receives beat 0 only, and the head consumes it, so its buffer keeps no reference but its read is still in flight. Slot 2 (X) allocates the third buffer. The ring wraps, and the new slot 0 (X) registers a hit on slot 2's tracker, which frees before M2 acts. M2 then allocates with a free tracker while every buffer is busy.
     - M2 also holds when it needs a buffer and none is free. The hold ends without help, because every buffer that no slot references belongs to a read in flight.

P4 holds for every shipped build. A slot can give up its buffer reference before the buffer's read completes (a slot whose active bytes lie in the first beats of a line, and every slot of a squashed or cancelled op, which the head drains without waiting for data). While a request sits in M2 at most NRP - 1 other slots hold references, and up to NTRK - 1 reads in flight can hold buffers that no slot references, so NRP buffers can all be busy while a tracker is free.

The model also ran with ``NOMERGE_ON_FLUSH`` and ``NOMERGE_ON_CANCEL`` both cleared and found no error (2,544,042 states). With the store write response rule in place, no-merge at a flush or a fault cancellation adds nothing to the data rule. It is kept, because the model gives AXI errors at random and so cannot show the other half of its reason, a younger load merging onto a tracker that waits for an error response it did not cause.

Decisions taken in the models
-----------------------------

* A load's line requests are generated in one step, and generation never stops early on a translation fault. The last request carries the last flag, so the head always finds the op's end. A generator that stopped at a fault seen in T2 would leave the last reserved slot without the flag.
* Only an op with no line request has an end marker slot. Every other op ends with the last flag on its last line request.
* A dead request parked on a walk or on the store signature leaves the park queue at once. The walk stays outstanding and its response releases nothing.
* A flush marks dead every request of the squashed ops that has not been filled, wherever it is. A fault cancellation marks dead only the requests of the op still in T1, T2 or the park queue. A request already on its way to M1 is filled live and drained by the head.
* A trap must be followed by a flush of every younger op. Without it a younger store never commits, and the first run of the message model stopped in that deadlock.
* An R beat carries either the line's version when its AR was issued or the current one, which stands for a memory that serves a read at any time between AR and R.
* The signature check is exact on the physical line. A hashed signature can only add parks.
* Trackers and buffers are taken lowest index first.
* A no-merge event marks the trackers in flight when it is taken, every tracker for a flush or cancellation and the trackers of the written line for a store write response. In the pipeline model a request counts as younger than the event if it reaches M1 after the event.
* The store write response and the completion of the store op are separate steps, so a load parked on the store can be released in any state after the response.

What the models leave out
-------------------------

* The message model runs with three slots and three buffers, so at most one of the two loads has two line requests. It ran past five minutes with four slots and was cut to three.
* The pipeline model runs with two trackers and three slots and buffers, which is smaller than a legal build (NRP >= 2 x NTRK). With four slots the safety properties were explored completely once (15,851,042 states in 118 s, no error), but the liveness proof did not finish within the five-minute budget, so that size is not part of ``make model``.
* The head of both models needs beat 0 only, so an AXI error is given on beat 0, and the case of a slot waiting for every beat of its line is not checked separately.
* Non-idempotent requests, fault-only-first trimming, misaligned fault requests, segment ops and the partial lane word carried between slots are not modeled.
* SFENCE.VMA, invalidate-during-refill, TLB replacement and the multiple-hit flush are not modeled. A walk response never arrives for an idle walk slot.
* Store pass 1, pass 2, write errors, combining and the second store are not modeled. The store writes one line in one transaction, so a response that names two lines is not modeled.
* The park queue and the load queue have no depth limit, and the start gate is not modeled. The signature check alone parks a younger load.
* In the pipeline model the ops, faults and data values are left out. Only one no-merge event is given per run.
