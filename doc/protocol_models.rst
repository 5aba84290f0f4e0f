Protocol models
===============

Two protocols of the block are checked with Murphi models. The first is the
list update of order, described clock by clock with the tables, slots and
picks of one color bank. The second is the ownership of the pass buffers
together with the write-combining buffer (WCB) of mask and the front-end AXI
master. Both models are explored exhaustively by Rumur at the smallest sizes
at which requests collide. A message that a state does not expect stops the
run with an error.

``make model`` translates each model with ``rumur --threads $(JOBS)``,
compiles the verifier with ``cc -O2 -mcx16 -pthread`` and runs it in
``build/model/``. A model passes when the verifier reports no error within
``MODEL_TIMEOUT`` (300 s). The target is not part of CI.

Order list
----------

The model (``dv/protocol/order_list.m``) describes one ``chd_order_list``
clock by clock, with the tables where the RTL holds them and the read timing
of each. One rule is one clock. In a clock the free pick can take a tag into
the allocation slot, one quad can be issued with the tag of that slot, one
response or time-limit response can enter the response path, and the quad in
the retire slot retires when the retire output is free or taken. The slot is
refilled in the same clock. Issue, retire and response each read their
tables in stage 0 and write them in stage 1, one clock later.

.. list-table::
   :header-rows: 1

   * - Table
     - Held in
     - Read
   * - busy per position
     - flip-flops
     - issue stage 0
   * - tail per position
     - RAM
     - issue stage 0, used in issue stage 1
   * - next and position per tag
     - RAMs
     - at the tag that the retire slot holds next, used in the next clock in
       retire stage 0
   * - head and tail flags per tag
     - flip-flops
     - response stage 0 (head), retire stage 0 (tail)
   * - in list, outstanding, returned, no coverage, ready and held per tag
     - flip-flops
     - stage 0, and stage 1 for the returned flag of the next quad
   * - ready and free bits of the two picks
     - registers
     - the flags of the clock before

A RAM returns the old entry when a read meets a write of the same entry. An
entry that belongs to no listed quad is undefined in the model, and a read
whose data is used stops the run when the entry is undefined. A stale entry
of an earlier quad with the same tag is therefore never taken for the
current one.

Both picks see their bits one clock late and may take any tag whose bit was
set then, except the tag that they took in that clock. After a take a pick
may also find nothing. The RTL skips the whole group of the tag it took,
so these choices contain every group size and every round-robin position of
``chd_order_pick``. A quad made ready in stage 1 is loaded into an open retire
slot directly, the successor of a retiring quad first, and otherwise the
ready pick fills the slot.

The shader answers every request once and in any order. It can also lose a
response, return a response under the tag of another quad, or send a
response with a tag that it does not hold. Abort can be raised at any time,
and a response with a tag that is not outstanding raises it. The shader time
limit is an event that can occur after abort once no issue is in flight,
because it comes 256 clocks after abort. After it, a time-limit response can
enter the response path in any clock without a real response, for any quad
in a list that has no response, which covers the single sweep over the tags
that the RTL makes. When the lists have drained, abort ends, and software
may then clear the fault.

The model checks these properties:

* the flags and RAMs always describe the lists in issue order, and every
  retire takes the oldest quad of its position;
* every read of a table whose data is used returns the entry of the current
  quad, from the RAM or forwarded;
* every issued quad retires exactly once, and no tag is twice in the lists;
* the free pick takes only free tags, and a held tag is always in use (in a
  list, outstanding, in the allocation slot or in a stage 1 register), so no
  tag is lost;
* a tag is never issued while the shader may still answer it;
* the retire slot holds only ready quads, and a returned quad at the head of
  its list is always ready or retiring, so no wake-up is lost;
* a quad retires with coverage only after its own response, which reaches
  the color array before the array is read in retire stage 0, and with no
  coverage only after the time limit;
* a real response is always accepted and a response with a tag that is not
  outstanding is always rejected;
* from every state abort completes and every ready quad can retire, and no
  state is a deadlock.

The ownership check of the shader is not applied after a mislabelled
response has been accepted for an outstanding tag, because the block cannot
tell such a response from a real one. Order, exactly-once retire, queueing
and abort completion are still checked in those states.

Forwarding
~~~~~~~~~~

The list update needs the following forwarding paths, and the model has
each of them. The last column gives the error that the model reports when
the path is removed.

.. list-table::
   :header-rows: 1
   :widths: 16 24 26 34

   * - Reader
     - Value
     - Forwarded from
     - Failure without it
   * - issue, stages 0 and 1
     - busy of its position in stage 0, and its tail, read in stage 0 and
       used in stage 1
     - issue in stage 1 at the same position, for the tail the one that was
       in stage 1 when the tail was read, kept as a flag and its tag
     - second quad not linked
   * - issue, stage 0
     - busy of its position
     - retire in stage 1 that empties the list
     - quad linked behind a retired quad and lost
   * - retire, stage 0
     - tail flag of the quad
     - issue in stage 1 at the same position
     - successor lost
   * - retire, stage 0
     - next pointer of the quad
     - issue in stage 1 linking after it
     - next pointer read before it is written
   * - retire, stage 0
     - next pointer of the quad, read a clock earlier
     - issue in stage 1 linking after it in the clock of the read, kept as a
       flag and its tag
     - next pointer read before it is written, because the RAM returned the
       old entry
   * - retire, stage 1
     - new head when the list empties
     - issue in stage 1 linked onto the retiring quad
     - successor lost (issue and retire in one clock)
   * - retire, stage 1
     - returned flag of the new head
     - response in stage 1
     - lost wake-up, the position hangs
   * - response, stage 0
     - head flag of the quad
     - retire in stage 1 whose successor is the quad
     - lost wake-up, the position hangs
   * - response, stage 0 (the response port in the RTL)
     - tag outstanding
     - accepted response in stage 1 with the same tag (in the RTL, the
       response taken in the clock before, and one on lane 0 in the same
       clock)
     - duplicate response accepted
   * - free pick
     - tag free
     - its own take of the clock before, by skipping the group of tags it
       took then
     - held tag taken, so a tag is issued twice
   * - ready pick
     - quad ready
     - its own take of the clock before, by skipping the group of tags it
       took then
     - quad retired twice, so the slot holds a quad that is not ready
   * - ready pick
     - quad ready
     - the tag in the retire slot, which is masked
     - quad retired twice, so the slot holds a quad that is not ready
   * - time-limit generator
     - quad without a response
     - accepted response in stage 1 with the same tag
     - time-limit response for a returned quad

The head check of a response needs no forwarding from an issue in stage 1,
because a response for that tag is not outstanding and is rejected. The
position read for the retire slot needs no forwarding either, because a quad
in issue stage 1 has no response and cannot enter the slot. The model
asserts this, as does ``a_slot_not_issuing`` in the order-list checker. The
free pick needs nothing from issue stage 1, because a tag is held from the
clock it is taken into the allocation slot.

The RTL has two further terms. The head check of a response leaves out the
quad in retire stage 1, and a tag is released by either stage 1 when its
retire and its last response meet there. The model passes without the first
term and with either release alone, and fails with a lost tag only when both
releases lose their forwarding, so neither is a path that the list needs
beyond the table.

The ``order`` task of ``make formal`` (Verification, Formal proofs) proves
the same list on the RTL at 8 tags and 2 positions, and the assertions of
the order-list checker check it in every test.

What the order model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The block has two lists, one per color bank, each with one issue, one
  response and one retire per clock and nothing shared between them. The
  model holds one list.
* Quad contents, colors and the late depth path are not modeled. The color
  and context arrays are checked only through the outstanding flag in the
  clock in which retire reads them.
* The request and response queues and the fault queue of the bank are not
  modeled. They only delay requests and responses, because a response is
  judged when the port takes it and its verdict travels with it. The model
  lets a response reach stage 0 in any clock after the issue stage 1 of its
  quad.
* Reset is not modeled. A tag held after the time limit is released only by
  its response in the model.
* Tags are modeled at 3, where two quads of one position meet a third quad
  at the other position or in the allocation slot. The RTL has a power of two
  tags, which the picks of the model do not depend on. The size of 4 was cut
  (see Results).
* The time limit is an event after abort, not a count of 256 cycles, and
  time-limit responses come for the quads without a response in any order.

Directed tests
~~~~~~~~~~~~~~

The model found no error in the list. With one path of the table removed it
reports an error after 3 to 10 clocks. For the eight paths of the list update
the trace is two quads of one position, issued and answered at one spacing.
``order_pair_sweep`` (and ``order_q1_t16_pair_sweep`` at one lane) issues two
quads at one position in each bank, 1 to 6 clocks apart, answers each after
1 to 14 clocks in every combination, and runs every case once alone and once
with a third quad at a second position of the bank issued between them, 2,352
cases in all. The order checks of the testbench and the assertions of the
order-list checker judge every case. In a coverage run of
``order_pair_sweep`` the merge of an issue with the retire of the last quad
of its list occurred 56 times and the kept next-pointer bypass was set in
323 clocks.

The other traces are cases that existing tests make many times: a second
response right behind the first (``order_double``), a take and an issue in
consecutive clocks (every test), two ready quads at two positions and a quad
held in the slot by the retire output (``order_random`` and
``order_collide``, with retire backpressure), and a quad given up after the
time limit and answered later (``order_abort``).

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
     - 105,309
     - 2,484,940
     - 67 s
     - no error
   * - pass buffers
     - 2 blocks of 2 tiles, 1 and 2 WCB entries, 2 groups, 3 primitive IDs,
       3 write IDs, 2 buffers
     - 1,224,760
     - 3,434,154
     - 56 s
     - no error

The times are the wall-clock times that ``make model JOBS=2`` printed on a
shared 8-core machine, for the verifier alone, at 74873ab. The whole target
took 2 min 17 s with translation and compilation. The order model spends more than half of
its run in the liveness proof, which uses one thread. Symmetry reduction is
on for tags, positions, blocks, tiles, WCB entries and write IDs.

Two larger sizes were tried and cut because they did not finish within five
minutes. The order model with 4 tags had explored 360,000 states with
70,079 more in its queue when it was stopped after five minutes, before its
liveness proof. The pass-buffer model with two entries and three blocks
had explored more than 11 million states after eight minutes.

Rules that the models fixed
---------------------------

Each rule below was needed for a model to pass, or is a choice the model had
to make. The RTL and the tests must follow them.

Order:

#. When an issue and the retire of the last quad of the list meet at one
   position in one clock, the issued quad becomes the head, and the list
   never appears empty.
#. A tag is outstanding from the clock after its request is taken until its
   first accepted response, and a response is judged in the clock it is
   taken. A response with a tag that was never issued, was freed, has
   already been answered or whose request has not been taken is a fault and
   is dropped. The model takes the request at issue stage 1 and judges a
   response as it enters stage 0, as the RTL would with no request or
   response queue.
#. A tag returns to the pool when its quad has retired and its response has
   arrived, whichever is later.
#. A quad enters the ready set exactly once, by its own response if it is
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
#. A quad stays in the ready set until it leaves the retire slot, and the
   tag in the slot is masked from the ready pick. Each pick leaves out the
   tags it took in the clock before, because it sees its bits a clock late.
#. A quad enters the retire slot only when it is ready, so never in the
   clock of its issue stage 1, and the position read for the slot needs no
   forwarding.
#. The time limit is raised only when no issue is in flight, so the set of
   quads without a response only shrinks during the single sweep of the
   time-limit generator.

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
