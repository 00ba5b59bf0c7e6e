Jewelry-QEC specification
=========================

``jrb_qec`` decodes a rotated surface-code patch round by round and keeps a
Pauli frame for 64 physical qubits. Syndrome rounds enter on one stream and
become detection events. Each stabilizer type is decoded on its own graph by a
union-find decoder over sliding windows, and every committed correction row
goes to the frame unit. The frame unit passes a physical op stream through the
frame in round order, and the pairing unit corrects each measurement outcome
with the frame bit of its measure. The block runs on one clock at 333.33 MHz
and shares no RTL with the RB engine. Ports, registers and field layouts are in
the Jewelry-QEC interface document.

::

  registers ------> jrb_qec_host <---- events, levels, frame (all units)

  syndromes ---> jrb_qec_front --X layers--> jrb_qec_dec (X) --Z corrections--+
                               --Z layers--> jrb_qec_dec (Z) --X corrections--+
                                                                              v
  ops in ---------------------------------------------------------> jrb_qec_frame ---> ops out
                                                                         | flip slots
  raw outcomes -----------------------------------------------------> jrb_qec_meas ---> corrected outcomes

Each decoder holds a ``jrb_qec_graph``, which runs one window at a time.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - value
     - meaning
   * - ``D``
     - 3, 5 or 7; shipped 5
     - code distance
   * - ``S``
     - (D*D - 1)/2
     - stabilizers of one type
   * - ``W``
     - 2D
     - layers in a decoding window
   * - ``C``
     - D
     - layers committed by a window that is not the last
   * - ``N``
     - W*S
     - vertices of a full window, boundary not counted
   * - ``NQ``
     - 64
     - frame qubits. Data qubit q of the patch is frame qubit q.

A syndrome round is taken to arrive at most once every 333 cycles (one a
microsecond). The budgets below are counted against that rate.

Code geometry
-------------

We use the layout of the rotated surface code that stim generates for
``surface_code:rotated_memory_z``, so that the supports can be checked against
an independent source. Data qubit ``q = i*D + j`` (row i, column j, both 0 to
D-1) sits at coordinate (2j+1, 2i+1). Stabilizers sit at the measure positions
(2x, 2y) with x and y in 0 to D. A position holds an X-type stabilizer when
x+y is odd and x is neither 0 nor D, and a Z-type stabilizer when x+y is even
and y is neither 0 nor D. Other positions hold nothing. The data qubits of a
stabilizer are those of (2x-1, 2y-1), (2x+1, 2y-1), (2x-1, 2y+1) and
(2x+1, 2y+1) that lie on the patch, which gives weight 4 in the bulk and 2 on
the boundary.

Stabilizers of one type are numbered 0 to S-1 in row-major order of their
position, y first, then x. The X-type outcomes of a round are bits 0 to S-1 of
the syndrome beat, and the Z-type outcomes bits S to 2S-1.

X-type stabilizers detect Z errors, so the X decoder corrects the frame's Z
bits. Z-type stabilizers detect X errors, and the Z decoder corrects the X
bits. Every data qubit lies in one or two stabilizers of each type.

The geometry is computed at elaboration by functions of D in
``jrb_qec_pkg``. No table is typed in.

Detection events
----------------

The front end counts every accepted syndrome beat as one round. The round
counter is 32 bits wide, starts at 0 after reset, is left alone by a clear,
and wraps. Rounds are compared in serial-number order: round a is before round
b when bit 31 of a - b is set.

A beat with FIRST opens a stream and a beat with FINAL closes it. A beat that
has both is a stream of one round. For each type, a beat inside a stream whose
valid bit for the type is set gives one layer, the XOR of its outcomes with the
previous outcomes of that type in the same stream. The previous outcomes are
zero at FIRST. When the type is marked random in CONFIG (sampled when the
FIRST beat is accepted), its first valid beat in the stream gives no layer and
only becomes the previous outcomes. The next layer of that type is then the
stream's first layer of the type, and it is marked *first*. The layers of a
type whose first round is deterministic are never marked *first*.

A FINAL beat that also has PERFECT carries syndromes computed from data-qubit
measurements. Its layers are marked *perfect* and have no measurement error.
A layer carries the round of its beat.

Each decoder receives one record per accepted round, in round order. The
record carries a layer or says that the round gives the type no layer (a beat
without the type's valid bit, the reference beat of a random type, a beat
dropped for having no open stream). Records also carry the end of a stream.

Decoding graph
--------------

A window holds R layers of one type (1 <= R <= W), loaded as rows 0 to R-1,
oldest first. Vertex (r, s) is stabilizer s in row r, and its id is
1 + r*S + s. The boundary is one virtual vertex with id 0. Every edge weighs
two half-steps and is empty, half or full.

The edges of vertex (r, s) are numbered in this order, which is also the tie
order:

.. list-table::
   :header-rows: 1

   * - slot
     - edge
   * - 0 to 3
     - the k-th data qubit of stabilizer s in ascending qubit order, to the
       other stabilizer of the type that holds it in row r, or to the boundary
       when no other does. Slots past the stabilizer's weight are absent.
   * - 4 (down)
     - to (r-1, s) for r > 0. For r = 0, to the boundary when the window's
       row 0 is a *first* layer, and absent otherwise.
   * - 5 (up)
     - to (r+1, s) for r < R-1. For r = R-1, to the boundary unless that
       layer is *perfect*, and absent when it is.

A data-qubit edge between two stabilizers and a stabilizer edge between two
rows are one edge each, shared by both ends. Edges to the boundary belong to
their one vertex, so a stabilizer may have two of them.

Decoding rule
-------------

The decoder is a union-find decoder written as synchronous rules, so that the
RTL and the reference model give the same correction bit for bit.

1. Load. Every vertex holds its defect bit, with the carried flips of the
   previous window XORed into row 0. Its id is its own, it has no parent, and
   every edge is empty.
2. Relax, one synchronous step at a time, until a step changes nothing. In
   one step every vertex v looks at itself and at the neighbors across its
   full edges, with the boundary always at id 0. When the smallest id m among
   them is below the id of v, v takes m and its parent becomes the lowest slot
   whose neighbor holds m. Otherwise id and parent stay. Ids and parents are
   kept from one pass to the next.
3. From the parent tree, every vertex has a subtree parity, the XOR of its own
   defect and the subtree parities of the vertices whose parent it is. A vertex
   without a parent is a root, and its cluster is active when its subtree
   parity is odd. A vertex whose parent is the boundary is inactive, and every
   other vertex takes the activity of its parent. The boundary is never
   active.
4. If no vertex is active, stop. Otherwise every edge gains one half-step for
   each active end, saturating at full, and go back to step 2.
5. The correction is the set of parent edges whose child has an odd subtree
   parity.

The parity and activity rules depend only on the tree, so the RTL evaluates
them in the same steps as the id rule. Steps taken at a fixed point change
nothing, so the RTL may detect stability some cycles late. The RTL runs two
steps a cycle (see Window time).

Windows and commit
------------------

Each decoder keeps the uncommitted layers of its type in a ring of W + C
layers, and a layer leaves the ring when its correction row has been pushed.
The records of a type are applied in round order. A record with a layer appends
it, and the end of a stream puts an end mark on the stream's last layer. The
mark is *immediate* when the closing record is the layer's own record, and
*deferred* when the stream ends with a later record that gives the type no
layer (a FINAL beat without the type's valid bit, or FIRST inside an open
stream). A stream whose last layer is already committed, or that gave the type
no layer, gets no mark.

Windows are chosen as if after every record the decoder ran at once. Let the
uncommitted layers be numbered from 0, oldest first.

- When one of layers 0 to W-1 has an end mark, the first such layer e closes
  the stream's last window, rows 0 to e, and every row is committed. The one
  exception is a deferred mark on layer W-1. It came after a window had started
  on those layers, so they are decoded as a normal window first.
- Otherwise, when W or more layers are present, rows 0 to W-1 form a normal
  window, and rows 0 to C-1 are committed.
- Otherwise the decoder waits.

A commit pushes one correction row of D*D bits for each committed row, in row
order, tagged with the row's round. Rows without a correction are pushed too.
Bit q of a row is set when the data-qubit edge of qubit q in that row is in the
correction. In a normal window, every stabilizer edge between rows C-1 and C
that is in the correction flips the defect of that stabilizer in the next
window's row 0, which is the current row C. The last window of a stream carries
nothing over.

Windows of one type run strictly in order, because each needs the carried
flips of the one before. The two types run independently.

Frontier
--------

The frontier of a type is the round below which every layer of the type is
committed. It is the round of the oldest uncommitted layer when there is one,
and otherwise the round after the last record applied. A round that gives the
type no layer is therefore passed as soon as every earlier layer is committed,
and when a stream's last window has committed, the frontier of each type is at
least the closing round plus one, whichever type the closing beat carried. A
type that gets no layers never holds back ops. The frontier moves only after
the correction rows of the layers it passes are in the correction queue.

Flow control
------------

Every stream input is ready out of reset and outside the clear cycle, except
as follows. The syndrome TREADY is low while either decoder cannot take a
record, which is while its ring is full. The op TREADY is low while the op
queue is full, and an op in the intake stage counts as queued for one cycle,
even a bad one that is then dropped. A bad op is refused like any other until
there is room. The raw outcome TREADY is low while the outcome queue is full.

A correction queue (16 rows a type) that is full stops its decoder's commit,
and a stopped decoder fills its ring. A stalled ``m_axis_op`` stops the forward
pointer, and a stalled ``m_axis_meas`` fills the outcome queue. No queue ever
drops data for lack of room.

The levels in OPQ_LEVEL, FLIPQ_LEVEL and OUTQ_LEVEL count the entries held. An
op in the intake stage and a beat presented on an output may or may not be
counted, so a level is exact only when it reads 0 with the block idle. A
decoder is busy (STATUS) from the start of a window's load to the push of its
last row.

Window time
-----------

The throughput target at D = 5 is that no input pattern stalls the syndrome
stream at one round every 333 cycles. A normal window starts when its W-th
layer is written, and the ring has room for C more layers, so the stream does
not stall as long as every window finishes within C*333 = 1,665 cycles.

The number of passes of a window follows from the rule. Take an active cluster
at some pass. It is odd, so at least one of the clusters that merged into it
was odd and not joined to the boundary at the pass before, and so back to a
single defect u. That defect's cluster grew at every step, and after 2k growth
steps it holds every vertex within k hops of u. Every stabilizer is at most
h = (D-1)/2 hops from the spatial boundary (measured from the package's
geometry: 1, 2 and 3 at D = 3, 5 and 7), so no cluster is active after 2h
growth steps, and a window takes at most 2h + 1 = D passes.

Within a pass, a parent tree spans at most N + 1 vertices with the boundary, so
its depth is at most N. The final id of a vertex arrives along its tree path,
so ids are stable within N steps. Subtree parities settle at most N steps after
the tree and activities at most N steps after the root's parity, so a pass
reaches its fixed point after K <= 3N steps.

The graph runs two steps a cycle. Each vertex evaluates the step twice between
its registers, and the second evaluation reads the first-step id, parent,
parity and activity of its neighbors, so the state after a cycle is the state
after two steps, and fixed points, trees and corrections are those of one step
at a time. A cycle counts as unchanged when its first step changes nothing.
The second step then changes nothing either, because a step from a fixed point
leaves the state as it is. A pass that reaches its fixed point after K steps
therefore has its first unchanged cycle at cycle ceil(K/2) + 1 of the pass,
which is at most 3N/2 + 1 because N is even at every D. The first pass has no
full edge, and the load sets parity and activity to the defect, so its first
cycle is unchanged.

The RTL adds these cycles (measured by the graph's and the decoder's unit
benches):

.. list-table::
   :header-rows: 1

   * - event
     - cycles after the event before
   * - graph's start, after the window choice
     - 1
   * - first cycle of steps, after the load
     - 2
   * - stability seen, the cycle after an unchanged cycle
     - 1
   * - each further pass: one cycle of growth, ceil(K/2) + 1 cycles of
       steps, stability seen
     - ceil(K/2) + 3, at most 3N/2 + 3
   * - done, after the last stability
     - 1
   * - first row pushed, through the commit pipeline
     - 3
   * - each further row pushed, queue ready
     - 1

From the graph's start to its done this gives at most 4 + (D-1)*(3N/2 + 3)
cycles. We write T(N, R) = 7 + R + (D-1)*(3N/2 + 3) for the bound from the
choice of a window of N vertices to the push of its last row, with R the
committed rows (C in a normal window, every row in a last window). The
worst case is a window of W rows that commits every row.

.. list-table::
   :header-rows: 1

   * - D
     - N
     - passes
     - cycles a further pass
     - worst case T(WS, W)
     - normal window T(WS, C)
     - budget C*333
   * - 3
     - 24
     - 3
     - 39
     - 91
     - 88
     - 999
   * - 5
     - 120
     - 5
     - 183
     - 749
     - 744
     - 1,665
   * - 7
     - 336
     - 7
     - 507
     - 3,063
     - 3,056
     - 2,331

At D = 3 and D = 5 the bound is under budget, so the stream never stalls at the
stated rate while the correction queues drain (see the rules on the op stream
under Pauli frame unit). At D = 7 it is not, and the D = 7 target is stated
only at p = 1%.

Latency from the FINAL beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The latency target at D = 5 is at most 1,665 cycles from the FINAL beat to the
last corrected outcome of the measures stamped T+1. It is measured with both
outputs always ready and every raw outcome of the D*D final measures accepted
before the FINAL beat. When the FINAL beat is accepted, the frame pointer must
already wait at the first of those measures, and neither correction queue may
be full. A testbench gets this by sending the measures early and no other op
that waits on the frontiers. We count from the cycle A in which the FINAL beat
is accepted.

The bounds below hold for every input that keeps the input rules of this
specification. A beat that is counted as a framing error is still an input,
and so is a beat stream faster than the stated rate. Two of the rules on the
op stream under Pauli frame unit carry the bound:

- The final data measures reach ``m_axis_op`` before the FINAL beat, so the
  frame pointer can wait at them.
- While an op waits on the frontiers, both types keep getting layers. An op
  that waits on one type while the other commits rows past it can fill a
  correction queue. That decoder then stops committing, and the latency adds
  the windows of the lagging type to its own.

The path has these terms.

- Front end. A beat is accepted while both rings hold fewer than W + C layers,
  and its record enters the ring in the next cycle that the ring has room, so
  one record can wait in the front end behind a full ring. With room in the
  ring, the FINAL record enters at the end of cycle A+1, and an idle decoder
  chooses the last window in cycle A+2. A record that waits behind a full ring
  enters in the cycle after the running window pushes its first row, and
  windows on the layers of the full ring run before any window that needs
  the record.
- Windows. When a window pushes its last row in cycle P, the decoder chooses
  the next window in cycle P+1. A window that was chosen before the FINAL
  record entered the ring was chosen in cycle A+1 at the latest.
- Commit and frame. Let P be the cycle in which the later of the two decoders
  pushes the last row of the last window of the FINAL beat's stream, or of
  the last window ahead of it for a type that the stream gave no layer. The pop
  moves its frontier to T+1 in cycle P+1. The frame takes that row into its
  row register in P+1, samples the frontier and applies the row in P+2, and
  executes the D*D measures one a cycle from P+3. Rows never wait in the
  correction queue, because the op at the frame pointer is a final measure,
  stamped after every row's round, so no commit stops.
- Pairing. Each flip reaches the pairing unit the cycle after its measure,
  pairs in the cycle after that, and its corrected outcome is presented in the
  next cycle. The last outcome is presented in cycle P + D*D + 5.

Every window therefore adds 1 + T cycles, counted from the end of the window
before it, or from cycle A for the first one. A first window chosen in cycle
A+2 adds one cycle more. We write T(yS, R) = a + b*y + R, with a = 3D + 4 and
b = 3(D-1)S/2. A last window of y rows takes 19 + 73y cycles at D = 5,
13 + 13y at D = 3 and 25 + 217y at D = 7, and a normal window 744, 88 and
3,056.

Latency at the stated rate
~~~~~~~~~~~~~~~~~~~~~~~~~~

At D = 3 a window ends within 93 cycles of the beat that lets it be chosen,
and the two windows of one record (below) within 107, so the decoder is idle at
every beat.

At D = 5 a normal window is chosen 2 cycles after the beat of its W-th layer,
A_W, with the decoder idle, and ends by A_W + 2 + 744 = A_W + 746. The beats
of later layers come at A_W + 333 and A_W + 666 at the earliest, and a beat at
A_W + 999 or later finds it ended. After it has committed its first C rows the
ring holds its other C layers and the layers of the later beats, fewer than W,
so only last windows follow it. The record that closes the stream can add a
second window:

- A FINAL beat that carries the type puts an immediate mark on its own layer.
- A FINAL beat without the type puts a deferred mark on the stream's last
  layer. At A_W + 333 that is layer W - 1, so the normal window runs as it is
  and a last window of C rows follows.
- A beat with FIRST inside the open stream closes it with a deferred mark and
  opens a new stream. With FINAL it is a one-round stream, whose one-row
  window follows the last window of the stream it closed. This is the longest
  case.

.. list-table::
   :header-rows: 1

   * - D
     - at the FINAL beat
     - the window ahead ends by
     - windows after it
     - last row pushed by
     - last outcome by
   * - 5
     - decoder idle, FINAL closes up to W layers
     - none
     - W = 10 rows (749)
     - A + 751
     - A + 781
   * - 5
     - decoder idle, FIRST with FINAL closes W - 1 layers
     - none
     - 9 rows (676), 1 row (92)
     - A + 771
     - A + 801
   * - 5
     - normal window, FINAL with the type at A_W + 333
     - A_W + 746 <= A + 413
     - D + 1 = 6 rows (457)
     - A + 871
     - A + 901
   * - 5
     - normal window, FINAL without the type at A_W + 333
     - A + 413
     - C = 5 rows (384)
     - A + 798
     - A + 828
   * - 5
     - normal window, FIRST with FINAL and the type at A_W + 333
     - A + 413
     - 5 rows (384), 1 row (92)
     - A + 891
     - A + 921
   * - 5
     - normal window, FINAL with the type at A_W + 666
     - A_W + 746 <= A + 80
     - D + 2 = 7 rows (530)
     - A + 611
     - A + 641
   * - 5
     - one-round stream a beat after the case of 921, whose windows still run
     - A - 333 + 891 = A + 558
     - 1 row (92)
     - A + 651
     - A + 681
   * - 3
     - decoder idle, FINAL closes up to W layers
     - none
     - W = 6 rows (91)
     - A + 93
     - A + 107
   * - 3
     - decoder idle, FIRST with FINAL closes W - 1 layers
     - none
     - 5 rows (78), 1 row (26)
     - A + 107
     - A + 121

At the stated rate the latency is therefore at most 921 cycles at D = 5, under
the 1,665 of the target, and 121 cycles at D = 3. We checked the cases with a
search over beat sequences at the stated rate, with every window at its bound
(one stream of up to 21 rounds followed by three beats of every kind at gaps of
333 to 1,000 cycles, and random sequences of up to 31 beats). It found no
longer case.

Latency for any beat timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When beats come closer than the stated rate, and always at D = 7 because its
windows outlast the budget, the decoder can fall behind by a whole ring. We
bound the windows from what the ring can hold.

- The windows that run from cycle A+1 up to the last window of the FINAL
  beat's stream decode only layers that are uncommitted at A+1 or come with
  the FINAL record. Later records belong to later streams, whose windows come
  after.
- At A the ring holds at most W + C - 1 layers, or the beat would not be
  accepted. The record of the beat before can still enter at the end of A, and
  the FINAL record can carry one more layer, so these windows commit at most
  L = W + C + 1 layers.
- Windows are chosen as if the decoder ran after every record. A normal
  window needs W uncommitted layers with no end mark among them, apart from a
  deferred mark on layer W - 1. Two normal windows commit 2C = W layers and
  leave at most C + 1, too few for a third.
- The C layers that a normal window decodes and leaves uncommitted belong to
  its stream, with no end mark before the last of them. Unless a later normal
  window takes them, they go to one last window of C rows or more.

A chain of k normal windows and m last windows that commits L layers takes
(k + m)(1 + a) + b(L + kC) + L cycles, because the normal windows decode kC
rows that they do not commit. For each k the largest chain has the most
windows:

- k = 0: L one-row windows, each a stream of one round.
- k = 1: a normal window, a last window of C rows and C + 1 one-row windows.
- k = 2: two normal windows, a last window of C rows and one one-row window.

The k = 2 chain is one stream with W + C uncommitted layers, whose beats come a
cycle apart, closed by a beat with FIRST, FINAL and the type. That beat opens a
one-round stream, and its FIRST gives the open stream a deferred mark on layer
W - 1 of the second normal window. The reference model runs the windows of
this chain at D = 5 as 10, 10, 5 and 1 rows. A decoder that is idle at A+1
holds fewer than W layers and no mark, so the FINAL record gives it at most the
two windows of the stated rate (801 cycles at D = 5). With the front end and
the frame the chains give:

.. list-table::
   :header-rows: 1

   * - D
     - L
     - k = 0
     - k = 1
     - k = 2
     - bound
   * - 3
     - 10
     - 284
     - 264
     - 272
     - 284
   * - 5
     - 16
     - 1,518
     - 1,718
     - 1,998
     - 1,998
   * - 7
     - 22
     - 5,400
     - 6,600
     - 7,956
     - 7,956

At D = 5 the bound for any input is 1,998 cycles, above the 1,665 of the
target, so the target is not shown for any input and stays a known miss. The
miss needs beats far faster than the stated rate and every window at its
bound. The deepest windows we know take a fifth of their bound or less (see
Deepest known pattern).

Deepest known pattern
~~~~~~~~~~~~~~~~~~~~~

The bound's worst case is not reached, because it needs 3N steps in every pass
after the first, which takes a tree of depth N each time. The deepest trees
come from long chains of defects whose lowest id sits at one end, so that the
id travels the whole chain, then the parity travels back and the activity out
again. The pattern below is the slowest pair of windows we know, found by a
local search over defect sets with the decoding rule. It is given as detection
events of the X type in an X memory at D = 5, with the Z type marked random in
CONFIG and free of events, over a stream of W + 1 = 11 rounds r0 to r0 + 10.
Layer k is round r0 + k. The beat of round r0 + 9 starts a normal window on
layers 0 to 9, and the FINAL beat with PERFECT at round r0 + 10 closes the
stream, so the last window holds layers 5 to 10. The normal window carries no
flips into it.

.. list-table::
   :header-rows: 1

   * - layer
     - X-type stabilizers with a detection event
   * - 0
     - 0, 2, 3, 4, 5, 7, 10
   * - 1
     - 3, 7, 8, 9, 11
   * - 2
     - 0, 2, 4, 6, 8, 11
   * - 3
     - 0, 1, 3, 5, 7, 11
   * - 4
     - 0, 1, 5, 7, 11
   * - 5
     - 0, 1, 5, 6, 7, 8, 11
   * - 6
     - 0, 1, 8, 10, 11
   * - 7
     - 0, 1, 4, 5, 6, 10, 11
   * - 8
     - 0, 1, 3, 4, 5, 8, 9, 10, 11
   * - 9
     - 0, 2, 4, 8
   * - 10
     - 1, 4, 5, 8, 9

Under the decoding rule the normal window takes five passes of 0, 150, 5, 107
and 6 steps, with a tree 51 deep in its second pass, which gives 151 cycles
from the graph's start to its done. The last window takes five passes of 0,
49, 15, 47 and 6 steps, which gives 76 cycles.

The directed latency test sends the FINAL beat right after the beat of round
r0 + 9, so that the normal window is still running when it is accepted. The
last window then holds layers 5 to 10, and the bound of this case is
1 + 744 + 1 + 457 + 30 = 1,233 cycles. The latency is measured by
``make run-qec_latency_d5``.

Chain of windows
~~~~~~~~~~~~~~~~

The directed chain case puts a normal window, the last window of its stream
and five one-row windows ahead of the final measures, the k = 1 chain of Latency
for any beat timing with one one-row window fewer. It uses the X memory of the
deepest known pattern at D = 5, with the Z type marked random in CONFIG.

- Stream A is rounds r0 to r0 + 10. The beats of r0 to r0 + 9 carry both valid
  bits, FIRST on r0 only. Their X outcomes give the detection events of
  layers 0 to 9 of the pattern, and their Z outcomes are zero. The beat of
  r0 + 9 starts a normal X window on layers 0 to 9.
- The beat of r0 + 10 has FINAL, the Z valid bit alone, zero Z outcomes and no
  PERFECT. It gives X a deferred end mark on layer 9, which is layer W - 1 of
  the running window, so a last X window of layers 5 to 9 follows it.
- Rounds r0 + 11 to r0 + 15 are five streams of one round. Each beat has
  FIRST, FINAL and PERFECT, the X valid bit alone and zero X outcomes, and
  gives X a one-row window. The last of them is the FINAL beat of the
  measurement, T = r0 + 15.
- Each beat is presented in the cycle after the one before is accepted.
- Before the first beat, 25 MX ops are sent, one for each data qubit, all
  stamped T + 1 = r0 + 16, and no other op. Their 25 raw outcomes are zero
  and are accepted before the beat of r0 + 11.

The X windows then run in the order 10 rows (normal), 5, 1, 1, 1, 1 and 1.
The latency is counted from the cycle the beat of round r0 + 15 is accepted to
the cycle the 25th corrected outcome is presented, with both outputs always
ready. The bound of this case is 1 + 744 + 1 + 384 + 5*(1 + 92) + 30 = 1,625
cycles. The corrected outcomes are checked against the reference model.

The same test runs the case of 921 cycles at the stated rate. The beats of r0
to r0 + 9 are those above, one every 333 cycles. The beat of r0 + 10 comes 333
cycles after the beat of r0 + 9 and has FIRST, FINAL and PERFECT, the X valid
bit alone and zero X outcomes. Its FIRST comes while stream A is open
(counted as ERR_FIRST), so it closes A and is a one-round stream of its own.
Then T = r0 + 10, and the 25 MX ops are stamped r0 + 11.

Pauli frame unit
----------------

The frame holds an X bit and a Z bit for each of the 64 qubits, all zero after
reset and after a clear.

Ops enter a queue of 64 entries in arrival order. An op with an unknown opcode,
or a two-qubit op whose two qubits are equal, is dropped at the input and
counted (ERR_BAD_OP). Every other op gets an effective stamp. When its stamp is
before the effective stamp of the previous queued op since reset or clear, and
that effective stamp is not before the round counter's next round, the op takes
that stamp and is counted (ERR_STAMP). A previous stamp that the rounds have
passed no longer binds, so that a stamp left behind during a long pause in the
op stream cannot read as a far future round after the counter has moved on by
half its range. An op whose effective stamp is
before the round counter's next round, as it stands at the start of the op's
handshake cycle, is late and is counted (ERR_LATE). An op and the beat of its
own round accepted in one cycle therefore make the op on time.

Two pointers walk the queue, both strictly in arrival order, and an entry is
freed when both have passed it.

- The forward pointer presents each op on ``m_axis_op`` with the effective
  stamp in place of the received one. It passes a Pauli without presenting it.
  It waits at a measure while the flip queue is full, and at a Z rotation until
  the frame pointer has executed that rotation.
- The frame pointer executes each op on the frame once the forward pointer has
  passed it, that is, once the op has been presented on ``m_axis_op`` or, for a
  Pauli, skipped. A Z rotation is executed first, as above. An op with effective
  stamp r that is not late waits until both frontiers have reached r (r is not
  after the frontier) and neither correction queue holds a row of a round before
  r. A late op waits for neither, and its order against rows of rounds before r
  is free.
- A correction row of round l is applied when the oldest op that the frame
  pointer has not executed has an effective stamp after l, or when every op
  accepted so far has been executed. That oldest op counts whether or not the
  forward pointer has passed it. The X decoder's rows flip Z bits and the Z
  decoder's rows flip X bits.

An op stamped r therefore sits after round r-1 and before round r. It is
executed after every correction of a round before r and before any correction
of round r or later. The measures of the data qubits whose outcomes give the
PERFECT beat of round T are stamped T+1, so that the corrections of that
layer reach their outcomes.

.. list-table::
   :header-rows: 1

   * - class
     - ops
     - frame rule
     - forwarded
   * - Pauli
     - X, Y, Z
     - X flips x, Z flips z, Y flips both
     - no
   * - one-qubit Clifford
     - H
     - swap x and z
     - yes
   * -
     - S, S dagger
     - z ^= x
     - yes
   * -
     - SX, SX dagger
     - x ^= z
     - yes
   * - two-qubit Clifford
     - CNOT (a control, b target)
     - x_b ^= x_a, z_a ^= z_b
     - yes
   * -
     - CZ
     - z_a ^= x_b, z_b ^= x_a
     - yes
   * -
     - SWAP
     - swap both bits of a and b
     - yes
   * - Z rotation
     - T, T dagger, PHASE
     - when x_a is set, an X op on a is forwarded just ahead of the rotation,
       and x_a is cleared
     - yes
   * - measure
     - MZ, MX
     - the flip is x_a (MZ) or z_a (MX). The frame is unchanged.
     - yes, and reserves a flip slot
   * - reset
     - RESET
     - x_a and z_a cleared
     - yes

The inserted X op carries the rotation's effective stamp, qubit a, zero in
every other field, and TUSER's inserted bit alone. A late op is forwarded with
TUSER's late bit.

Rounds given to the unit must stay within 2^31 of each other, so that serial
order is defined. The frame order also puts three rules on the op stream, and
the block can stall without them until a clear.

- Syndrome extraction circuits must not pass through this unit, because their
  ops would wait on corrections that need later rounds.
- The final data measures of a stream must be able to reach ``m_axis_op``
  before the stream's FINAL beat. No Z rotation stamped after the frontier may
  precede them, and the ops waiting ahead of them must leave room for all D*D
  of them in the op queue and the flip queue.
- While an op waits on the frontiers, both types must keep getting layers.
  Rows of the type that moves on wait behind the op, and once 16 rows and a
  full ring of that type are held, the syndrome stream stalls until the other
  type commits past the op's stamp. When that type's stream is open and gets
  no more layers, only a clear ends the stall. A type that has a layer in
  every round of a stream of two or more rounds, apart from the reference
  round and the final beat, never holds the block for good, because its
  windows keep being chosen and the closing beat lets its last window run.
  Streams of one round are not exempt, and they can stall the block for a
  while. A run of one-round streams whose beats carry only X gives Z no
  layers, so while an op waits on Z's windows of an earlier stream, X rows
  pile up behind it and the syndrome stream stalls until those windows end.
  The latency bounds under Window time hold only for inputs in which no op
  ahead of the final measures waits in this way.

Measurement pairing
-------------------

A measure reserves a flip slot in the cycle it is first presented on
``m_axis_op``, and the frame pointer fills the oldest unfilled slot when it
executes the measure. Both happen in forward order. Raw outcomes enter a second queue in
arrival order. When the oldest slot is filled and the oldest outcome is
present, the two leave as one corrected outcome. Its sequence number counts
the slots reserved since reset or clear.

Both queues hold 64 entries, as many as the op queue. The final data measures
of a patch are forwarded before their flips can exist, because their outcomes
make the PERFECT beat that the flips wait for, so no outcome of a forwarded
measure is ever refused for lack of room. A full flip queue stops the forward
pointer at a measure, and ``s_axis_meas`` TREADY is low only while the outcome
queue is full.

A raw outcome that arrives when every reserved slot already has its outcome
is dropped and counted (ERR_UNPAIRED). A slot reserved in the cycle an outcome
is accepted counts as reserved for that outcome, and outcomes still pair with
slots in order.

Clear and reset
---------------

A clear (CTRL.CLEAR) takes one cycle, the clear cycle, which is the cycle after
the write's last handshake. In the clear cycle no stream input is ready and no
beat is loaded into either output register, so a beat first presented in the
clear cycle was loaded before it and is the last one out. A measure first
presented in the clear cycle reserves its slot there, and its outcome is owed
to the discard counter below. At the end of the clear cycle the open stream is
dropped,
every record, row or op still in flight inside the block is dropped, both rings, windows, carried flips and
correction queues are emptied, both frontiers move to the round counter's next
round, the op queue and both pointers, the previous stamp, the flip queue and
the outcome queue are emptied, the sequence number returns to 0, and the frame
is zeroed. The round counter, the registers, the error bits and the counters
are left alone. A beat already presented on ``m_axis_op`` or ``m_axis_meas``
stays presented until it is taken, as AXI4-Stream requires, and nothing queued
behind it survives. A stream that closed before the clear counts as done for
STREAM_DONE when the frontiers move, and the open stream that the clear drops
never does.

A clear does not stop outcomes already in flight from the readout. At the end
of the clear cycle, the number of reserved slots whose outcomes have not
arrived is added to a discard counter, and that many raw outcomes are dropped
first after the clear. They are counted in DISCARDS, apart from the errors.
The discard counter holds up to 65,535 owed outcomes and saturates there.
This keeps the outcome of a measure forwarded before a clear from pairing with
the slot of a measure forwarded after it.

While ``rst_n`` is low no port accepts a transfer and no output offers one.
Reset clears everything a clear does, and also the round counter, registers,
error bits and counters. The readout source must be reset with the block,
because outcomes in flight across a reset cannot be told apart.

Errors
------

.. list-table::
   :header-rows: 1

   * - bit
     - case
     - action
   * - ERR_NO_STREAM
     - syndrome beat without FIRST while no stream is open
     - the round is counted and gives no layer
   * - ERR_PERFECT
     - PERFECT without FINAL
     - taken as an ordinary round
   * - ERR_FIRST
     - FIRST while a stream is open
     - the open stream is closed as by a FINAL without PERFECT at the round
       before, then the new one opens
   * - ERR_BAD_OP
     - unknown opcode, or a two-qubit op on one qubit
     - dropped, not forwarded
   * - ERR_LATE
     - op whose effective stamp is before the next round
     - takes its turn in arrival order without waiting for corrections
   * - ERR_STAMP
     - stamp before the previous op's effective stamp
     - takes the previous effective stamp
   * - ERR_UNPAIRED
     - raw outcome with no reserved slot waiting for one
     - dropped

Each error sets its sticky bit in ERR and increments its 32-bit saturating
counter, once for each case. A beat with PERFECT and neither FINAL nor an open
stream counts both ERR_NO_STREAM and ERR_PERFECT. An op that takes the previous
stamp is never late, because that stamp is not before the next round.
ERR_BAD_OP, ERR_LATE and ERR_STAMP are counted two cycles after the op's
handshake, and the other errors and DISCARDS in the cycle of the handshake that
carries the case.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - figure
   * - corrections against the reference model
     - bit-exact on every window of every test
   * - every commit explains the defects of its rows
     - every window, checked in simulation
   * - syndrome rounds at one per 333 cycles, D = 5
     - no TREADY stall for any input, worst-case window time under C*333 cycles
   * - the same at D = 7
     - no stall at p = 1%
   * - FINAL beat to the last corrected outcome of the measures stamped T+1,
       D = 5
     - at most 1,665 cycles for any input
   * - logical failures of a Z memory of 3D rounds at p = 1%
     - D = 5 below D = 3, each at most twice PyMatching's on the same samples
   * - frame-corrected outcomes
     - equal to those of the intended circuit whenever the true errors times
       the committed corrections is a stabilizer, otherwise counted as a
       logical failure

The noise of the statistical targets is phenomenological: independent X and Z
flips of each data qubit with probability p before every round, and a flip of
each syndrome outcome with probability p.

Test plan
---------

Every top-level test runs the block against the reference model and the
plant. The scoreboard hands each accepted syndrome beat, op and raw outcome to
the model in the order the model takes them within a cycle, and compares with
it every correction row that the frame unit takes from a decoder (round and
bits, in push order for each type), every op first presented on
``m_axis_op`` with its TUSER, and every corrected outcome. At the end of a
test it reads back ERR, EVENT, every counter, level and frontier, STATUS and
the frame, and compares them with the model. After a clear, WINDOWS and
WEIGHT may lag the model by the rows it had committed and the block had not
applied. The plant checks every corrected outcome of a memory shot against the
intended circuit, as the Targets section states. A test therefore passes only
when the block matches the model on everything it presents. The cover points
below say which cases the tests must reach, and each is a named
``cover property`` whose label is the point name.

- Points on internal signals sit in the bound checkers and are listed in
  ``dv/coverage/points_qec_chk.txt``. Points seen at the ports sit in the
  testbench (``dv/qec_top/jrb_qec_tb_cover.sv``) and are listed in
  ``dv/coverage/points_qec_tb.txt``. ``make coverage`` fails when a listed
  point is missing from the merged coverage data or has no hit.
- A testbench point combines the ports with what the testbench knows of the
  stream framing and the clear cycle. It reads the monitor at the falling edge,
  so that its flags hold for exactly the next rising edge. Every run ends with
  a log line (``testbench cover points``) that names the testbench points it
  hit.
- The tests of this plan are ``qec_plan_*`` in
  ``dv/qec_top/jrb_qec_tb_tests_plan.svh``, run at D = 3 and D = 5. A test
  written for a testbench point requires at its end that the point was hit, so
  a change that stops the stimulus from reaching it fails the test. Each takes
  1 to 7 seconds in the simulator (``make run-NAME``, compile included).
- Checker points are confirmed only by ``make coverage``, which merges the
  runs at both distances. The last windows of 7 to 10 rows exist only at
  D = 5. The test named for a point is the test that aims at it.

Three aimed tests need notes. ``qec_plan_corrq`` holds an op stamped one round
after a stream's first round, whose one X layer stays uncommitted because the
later beats carry only the Z type. The Z decoder commits rows behind the op
until its correction queue and its ring are full and the syndrome stream
stalls, which is the stall that the rules on the op stream under Pauli frame
unit warn of, and a clear ends it. ``qec_plan_last_rows`` runs memories of 2
to W + 1 noisy rounds. The measured type then gets n + 1 layers with an
immediate end mark, and the other type n - 1 layers with a deferred mark,
which gives every last window size and a deferred mark on layer W - 1.
``qec_plan_carry`` flips one outcome in the round that gives row C - 1 of the
first window, and asks the model before the run that the window carries that
flip into the next one.

.. list-table:: Cover points in the checkers
   :header-rows: 1

   * - point
     - meaning
     - observed in
     - test
   * - ``cp_qec_deferred_mark``
     - a window whose last layer has a deferred end mark
     - decoder checker
     - ``qec_plan_last_rows``
   * - ``cp_qec_last_rows_1`` to ``cp_qec_last_rows_10``
     - a last window of each row count from 1 to W (1 to 6 at D = 3)
     - decoder checker
     - ``qec_plan_last_rows``
   * - ``cp_qec_carry_nonzero``
     - a normal window that carries a flip into the next window's row 0
     - decoder checker
     - ``qec_plan_carry``
   * - ``cp_qec_corrq_full``
     - a correction queue full
     - decoder checker
     - ``qec_plan_corrq``
   * - ``cp_qec_clear_dec_idle``, ``cp_qec_clear_dec_decode``,
       ``cp_qec_clear_dec_commit``
     - a clear while the decoder is idle, decodes a window, or commits rows
     - decoder checker
     - ``qec_plan_clear`` (idle, decode), ``qec_plan_corrq`` (commit)
   * - ``cp_qec_opq_full``
     - the op queue full
     - frame checker
     - ``qec_plan_queues``
   * - ``cp_qec_flipq_full``, ``cp_qec_outq_full``
     - the flip queue full, the raw outcome queue full
     - pairing checker
     - ``qec_plan_queues``
   * - ``cp_qec_late_pauli``, ``cp_qec_late_clifford``,
       ``cp_qec_late_rotation``, ``cp_qec_late_measure``,
       ``cp_qec_late_reset``
     - a late op of each class
     - frame checker
     - ``qec_plan_late``
   * - ``cp_qec_stamp_order``
     - an op that takes the previous effective stamp
     - frame checker
     - ``qec_plan_late``, ``qec_plan_errors``
   * - ``cp_qec_insert_x``
     - an X inserted ahead of a Z rotation
     - frame checker
     - ``qec_plan_late``
   * - ``cp_qec_frontiers_hold``
     - a measure at the frame pointer held because both frontiers are below
       its stamp
     - frame checker
     - ``qec_plan_queues``
   * - ``cp_qec_clear_owed``
     - a clear with reserved slots whose outcomes have not arrived
     - pairing checker
     - ``qec_plan_clear``

.. list-table:: Cover points in the testbench
   :header-rows: 1

   * - point
     - meaning
     - observed at
     - test
   * - ``cp_qec_err_no_stream``, ``cp_qec_err_perfect``,
       ``cp_qec_err_first``, ``cp_qec_err_bad_op``, ``cp_qec_err_late``,
       ``cp_qec_err_stamp``, ``cp_qec_err_unpaired``
     - a read of the error's ERR_COUNT word returns a non-zero count
     - AXI4-Lite port
     - ``qec_plan_errors``
   * - ``cp_qec_one_type_perfect_x``, ``cp_qec_one_type_perfect_z``
     - an open stream closed by a FINAL PERFECT beat that carries only that
       type (row Q1 of the design review)
     - syndrome port, stream framing
     - ``qec_plan_last_rows``
   * - ``cp_qec_discards``
     - a read of DISCARDS returns a non-zero count
     - AXI4-Lite port
     - ``qec_plan_clear``
   * - ``cp_qec_stalls``
     - a read of STALLS_X or STALLS_Z returns a non-zero count
     - AXI4-Lite port
     - ``qec_plan_corrq``
   * - ``cp_qec_inserted_x``, ``cp_qec_late_forward``
     - an op taken from ``m_axis_op`` with TUSER's inserted or late bit
     - op output port
     - ``qec_plan_late``
   * - ``cp_qec_one_round_stream``
     - a beat with FIRST and FINAL accepted while no stream is open
     - syndrome port, stream framing
     - ``qec_plan_errors``
   * - ``cp_qec_clear_open_stream``
     - a clear cycle with a stream open
     - clear cycle, stream framing
     - ``qec_plan_clear``, ``qec_plan_corrq``
   * - ``cp_qec_reset_open_stream``
     - ``rst_n`` low with a stream open
     - ``rst_n``, stream framing
     - ``qec_plan_clear``

The tests of this plan and what each asserts beyond the scoreboard:

.. list-table::
   :header-rows: 1

   * - test
     - asserts
   * - ``qec_plan_errors``
     - every error counted as the model counts it, each counter read back
       non-zero, and a stream of one round
   * - ``qec_plan_late``
     - five late ops, one of each class, an inserted X ahead of an on-time and
       a late rotation, and one op that takes the previous stamp, each counted
   * - ``qec_plan_queues``
     - the op stream refused with OPQ_LEVEL at 63 or 64, then 64 of 65 measures
       forwarded with FLIPQ_LEVEL and OUTQ_LEVEL at 64, no outcome refused and
       none corrected before the rounds reach their stamp, and all 65 after
   * - ``qec_plan_corrq``
     - the syndrome stream stalled with the stream open, the Z decoder busy,
       FRONTIER_X at the first round, STALLS_Z non-zero and at least 16 model
       rows owed, then a clean memory shot after the clear
   * - ``qec_plan_clear``
     - both decoders busy just before the clear and no window time recorded
       after it, DISCARDS at 4 after a clear with four outcomes owed, and a
       memory shot after each clear and after the reset
   * - ``qec_plan_last_rows``
     - Z and X memories of 2 to W + 1 rounds against the model and the plant,
       then deferred marks at the stated rate from a one-type PERFECT beat and
       from FIRST inside an open stream
   * - ``qec_plan_carry``
     - the model's carry from the chosen defects, then a Z and an X memory
       with that flip
