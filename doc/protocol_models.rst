Protocol models
===============

Two protocols of the block are checked with Murphi models before their RTL
is written. The first is the per-position list of order, with the list
update pipelined over two stages. The second is the ownership of the pass
buffers together with the write-combining buffer (WCB) of mask and the
front-end AXI master. Both models are explored exhaustively by Rumur at the
smallest sizes at which requests collide. A message that a state does not
expect stops the run with an error.

``make model`` translates each model with ``rumur``, compiles the verifier
with ``cc -O2 -mcx16 -pthread`` and runs it in ``build/model/``. A model
passes when the verifier reports no error. The target is not part of CI.

Order list
----------

The model (``dv/protocol/order_list.m``) describes order clock by clock. One
rule is one clock, in which at most one quad is issued, one response is
received and one ready quad is retired, in any combination and at any
positions. Each of the three operations reads its tables in stage 0 and
writes them in stage 1, one clock later.

.. list-table::
   :header-rows: 1

   * - Table
     - Contents
   * - head, tail, busy
     - per position: first and last tag of the list, list not empty
   * - next
     - per tag: the next younger tag at its position
   * - position
     - per tag: the position of its quad
   * - in list, outstanding, returned, no coverage
     - per tag
   * - ready
     - the ready queues, as a set of tags

The shader answers every request once and in any order. It can also lose a
response, return a response under the tag of another quad, or send a
response with a tag that it does not hold. Abort can be raised at any time,
and a response with a tag that is not outstanding raises it. The shader time
limit is an event that can occur at any time after abort. After it, order
generates a time-limit response for each quad in a list that has no
response, one per clock on the response path. When the lists have drained,
abort ends, and software may then clear the fault.

The model checks these properties:

* the tables always describe the lists in issue order, and every retire takes
  the oldest quad of its position;
* every issued quad retires exactly once, and no tag is twice in the lists;
* a tag is never issued while the shader may still answer it;
* a returned quad at the head of its list is always queued or retiring, so
  no wake-up is lost;
* a quad retires with coverage only after its own response, and with no
  coverage only after the time limit;
* a real response is always accepted and a response with a tag that is not
  outstanding is always rejected;
* from every state abort completes, and no state is a deadlock.

The ownership check of the shader is not applied after a mislabelled
response has been accepted for an outstanding tag, because the block cannot
tell such a response from a real one. Order, exactly-once retire, queueing
and abort completion are still checked in those states.

RTL tables
~~~~~~~~~~

The model keeps a head and a tail per position and reads every table in
stage 0. The RTL (``chd_order_list``, one per color bank) holds the same lists
in other tables, which adds read timing that the model does not have.

.. list-table::
   :header-rows: 1

   * - Model
     - RTL
   * - busy per position
     - busy per position, in flip-flops
   * - tail per position, read in issue stage 0
     - tail per position in a RAM, read in issue stage 0 and used in stage 1
   * - head per position
     - a head flag per tag
   * - tail compared with the retiring quad
     - a tail flag per tag
   * - next and position per tag, read in retire stage 0
     - next and position per tag in RAMs, read in the clock before retire
       stage 0 at the tag that the retire slot holds next, and again in every
       clock the tag waits in the slot
   * - any ready quad retires
     - the quad in the retire slot retires, and the slot is loaded by the
       successor of a retiring quad, by a quad whose response finds it oldest
       at its position, or by the ready pick
   * - any free tag is issued
     - the free pick takes a tag into an allocation slot, and the tag is held
       from then until it returns to the pool

A RAM returns the old entry when a read meets a write of the same entry, and
both picks see their flags through a register, one clock late.

Forwarding
~~~~~~~~~~

The list update of the RTL needs the following forwarding paths. The last
column says whether the model has the path. For the paths it has, the
failure is the one the model shows when the path is removed. The paths it
lacks come from the RAM read timing and the picks of the RTL, and for those
the failure is the hazard that the path closes.

.. list-table::
   :header-rows: 1
   :widths: 16 24 26 22 12

   * - Reader
     - Value
     - Forwarded from
     - Failure without it
     - In the model
   * - issue, stages 0 and 1
     - busy of its position in stage 0, and its tail, read in stage 0 and
       used in stage 1
     - issue in stage 1 at the same position, for the tail the one that was
       in stage 1 when the tail was read, kept as a flag and its tag
     - second quad not linked
     - yes, both in stage 0
   * - issue, stage 0
     - busy of its position
     - retire in stage 1 that empties the list
     - quad linked behind a retired quad and lost
     - yes
   * - retire, stage 0
     - tail flag of the quad
     - issue in stage 1 at the same position
     - successor lost
     - yes
   * - retire, stage 0
     - next pointer of the quad
     - issue in stage 1 linking after it
     - next pointer read before it is written
     - yes
   * - retire, stage 0
     - next pointer of the quad, read a clock earlier
     - issue in stage 1 linking after it in the clock of the read, kept as a
       flag and its tag
     - next pointer read before it is written, because the RAM returned the
       old entry
     - no
   * - retire, stage 1
     - new head when the list empties
     - issue in stage 1 linked onto the retiring quad
     - new quad lost (issue and retire in one clock)
     - yes
   * - retire, stage 1
     - returned flag of the new head
     - response in stage 1
     - lost wake-up, the position hangs
     - yes
   * - response, stage 0
     - head flag of the quad
     - retire in stage 1 whose successor is the quad
     - lost wake-up, the position hangs
     - yes, as the head of the position
   * - response, stage 0
     - tag outstanding
     - accepted response in stage 1 with the same tag
     - duplicate response accepted
     - yes
   * - free pick
     - tag free
     - its own take of the clock before, by skipping the group of tags it
       took then
     - tag issued twice
     - no, the model forwards the issue in stage 1
   * - ready pick
     - quad ready
     - its own take of the clock before, by skipping the group of tags it
       took then, and the tag in the retire slot, which is masked
     - quad retired twice
     - no
   * - time-limit generator
     - quad without a response
     - accepted response in stage 1 with the same tag
     - quad queued twice
     - yes

The head check of a response needs no forwarding from an issue in stage 1,
because a response for that tag is not outstanding and is rejected. The
position read for the retire slot needs no forwarding either, because a quad
in issue stage 1 has no response and cannot enter the slot
(``a_slot_not_issuing`` in the order-list checker). The free pick needs
nothing from issue stage 1, because a tag is held from the clock it is taken
into the allocation slot.

The paths that the model lacks are checked on the RTL by the ``order`` task of
``make formal`` (Verification, Formal proofs), which proves the list with its
three RAMs and both picks at 8 tags and 2 positions, and by the assertions of
the order-list checker in the tests. They are not in the model, and its
results below do not cover them.

What the order model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The block issues and retires two quads per clock. The two issues of a
  clock are at different positions (one even and one odd quad column) and
  the two retires are at different positions, so the model keeps one of
  each. Two responses in one clock are not modeled.
* The ready queues are modeled as a set from which any quad may retire, which
  covers every queue order.
* Quad contents, colors, banks and the late depth path are not modeled.
* The RTL tables above are not modeled. The model reads
  every table in stage 0, retires any ready quad and issues any free tag, so
  it has neither the retire slot, the picks nor the RAM read timing.
* Reset is not modeled. A tag held after the time limit is released only by
  its response in the model.
* Tags are modeled at 3, where a list of two quads at one position meets a
  third quad at another. The size of 4 was cut (see Results).
* The time limit is an event after abort, not a count of 256 cycles.
  Responses can arrive in the clock after issue, which covers every latency.
  Time-limit responses come for the quads without a response in any order,
  which covers the single sweep over the tags that the RTL makes.

Pass buffers
------------

The model (``dv/protocol/pass_buffers.m``) describes the two pass buffers,
the binner, the WCB, the coarse rows, the fine segments in memory, the
front-end master and the back end as messages and unit steps, one per rule.

The binner sends block records of ascending primitive IDs, each with one
tile of the block, ends a pass between primitives, and waits for the next
buffer in turn. The WCB follows the rules of the architecture: hit, miss on a
free, closed or open entry, spill, fill, merge, eviction, coarse update and
flush. Write bursts complete in any order. Each fine word of a new pass is
stale, which stands for any bits left by an older pass, and merging a stale
word is an error. The back end takes the ready buffers in turn, reads from
its buffer and releases it. Abort can be raised at any time. It discards the
WCB and the queued coarse updates, lets issued bursts complete and frees
both buffers when no burst is outstanding.

The model checks these properties:

* when a pass becomes ready, every coarse bit is set exactly when its tile
  holds an ID of that group, and every fine word equals the IDs binned for
  its tile;
* a coarse bit is set only over a current fine word, and WCB entries hold
  only binned IDs;
* no stale word is merged, and no segment is read with a write outstanding
  or written twice at once;
* the front end and the back end never hold one buffer, writes go only to the
  buffer being binned, and a buffer is freed only with no burst outstanding;
* passes are rendered in binning order;
* from every state, in the runs without abort, every pass is binned and
  rendered, and in the runs with abort, abort completes.

The model starts four times: with one and with two WCB entries, each with
and without abort. One entry with two blocks is the smallest size at which a
spilled block is filled again. Two entries exercise the choice of victim.

What the pass-buffer model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A record carries one tile. A primitive that covers both tiles of a block
  sends one record per tile.
* Record and state-record writes, read errors, window checks and the pass
  descriptor are not modeled. The back end is one read per pass.
* A spilled block is filled again only in the runs with one entry. Two
  entries with three blocks, where two fills can be outstanding at once,
  were cut (see Results).
* Burst beats, strobes inside a word and the WCB pipeline are not modeled.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Time
     - Result
   * - order list
     - 3 tags, 2 positions
     - 73,277
     - 579,190
     - 23 s
     - no error
   * - pass buffers
     - 2 blocks of 2 tiles, 1 and 2 WCB entries, 2 groups, 3 primitive IDs,
       3 write IDs, 2 buffers
     - 1,224,760
     - 3,434,154
     - 89 s
     - no error

The times are wall-clock times on a shared 8-core machine. Most of each run
is the liveness proof, which uses one thread. Symmetry reduction is on for
tags, positions, blocks, tiles, WCB entries and write IDs.

Two larger sizes were tried and cut because they did not finish within five
minutes. The order model with 4 tags had explored more than 830,000 states
after four minutes. The pass-buffer model with two entries and three blocks
had explored more than 11 million states after eight minutes.

Rules that the models fixed
---------------------------

Each rule below was needed for a model to pass, or is a choice the model had
to make. The RTL and the tests must follow them.

Order:

#. When an issue and the retire of the last quad of the list meet at one
   position in one clock, the issued quad becomes the head, and the list
   never appears empty.
#. A tag is outstanding from the clock after its issue until its first
   accepted response. A response with a tag that was never issued, was
   freed, has already been answered or is being issued in that clock is a
   fault and is dropped.
#. A tag returns to the pool when its quad has retired and its response has
   arrived, whichever is later.
#. A quad enters a ready queue exactly once, by its own response if it is
   the head by then, otherwise by the retire of its predecessor.
#. On abort the issue input closes. A quad that already has its tag completes
   its issue. Retire continues in list order.
#. After the time limit, a quad in a list without a response gets a
   time-limit response on the response path and retires with no coverage.
   Its real response, if it arrives later, is accepted without a fault and
   releases the tag. A quad keeps no coverage even when its real response
   arrives before it retires.
#. Abort ends when the lists and pipelines are empty. It does not wait for
   tags held after the time limit.

Pass buffers:

#. The fill of a spilled block waits until every eviction of its segment has
   its write response and its coarse row update. Waiting for the write
   response alone lets the merge miss the words of the eviction.
#. The merge mask is the coarse row of the open group read at merge time.
#. A WCB entry waiting for its fill is not a victim. A miss takes a free
   entry, else a closed entry that is not waiting for a fill, else an open
   entry that is not waiting for a fill, and otherwise waits.
#. At most one write of a fine segment is outstanding.
#. A buffer becomes ready only after every write response and coarse update
   of its pass.
#. On abort the WCB and the queued coarse updates are discarded, issued
   bursts complete, and an entry whose fill read is outstanding is not
   reused until the data returns. Both buffers are freed when no burst is
   outstanding on either master, and both units restart with buffer 0.
#. Spilled flags clear when the group advances. Keeping them is safe and
   costs an extra read.

The pass-buffer model fails when rule 1, 3, 5 or 6 is removed, when the fill
merges every word, and when a spill does not mark its block.
