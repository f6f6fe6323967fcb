Code generator and code fetch
=============================

The code generator (``kg_codegen``) holds the two Legendre sequences from
which every B1C ranging code is formed. It fills them after reset and then
serves word-wide reads to its clients through one round-robin read port. Each
correlator lane has its own code fetch (``kg_code_fetch``), which is one
client of that port, and the acquisition replica is one more. The
secondary-code synchronizer has a read port of its own on the secondary
store. The fetch keeps, for each of the lane's eight channels,
short chip buffers that run ahead of the channel's code phase, and answers a
lookup of a chip index with the data and pilot chips around it and the
secondary chip.

Ranging codes
-------------

The Legendre sequence of prime length N is L(k) = 1 when k is a nonzero
quadratic residue modulo N, and L(k) = 0 otherwise (L(0) = 0). A code with
phase difference w and truncation point p has the chips

   C(n; w, p) = L(a) xor L(b), with a = (n + p − 1) mod N and b = (a + w) mod N.

.. list-table::
   :header-rows: 1

   * - Code
     - N
     - Chips n
     - w
     - p
   * - Data and pilot primary
     - 10,243
     - 0 to 10,229
     - 1 to 5,121
     - 1 to 10,243
   * - Pilot secondary
     - 3,607
     - 0 to 1,799
     - 1 to 1,803
     - 1 to 3,607

A chip value is the bit itself (0 or 1). The lane maps it to a sign.

The two values a and b are the *pointers* of the code. From one chip to the
next each pointer steps by one and wraps from N − 1 to 0. At the code epoch
(chip 10,229 followed by chip 0, or secondary chip 1,799 followed by 0) both
pointers reload, to p − 1 and (p − 1 + w) mod N.

Legendre stores
---------------

Each sequence is kept as bits in 32-bit words. Bit k of a store is bit
(k mod 32) of word k / 32. The unused bits of the last word read as 0.

.. list-table::
   :header-rows: 1

   * - Store
     - N
     - Words
     - Valid bits of the last word
     - Form
   * - Primary (``STORE_PRIMARY``)
     - 10,243
     - 321 (``PRIMARY_WORDS``)
     - 3
     - One-port RAM (``kg_ram_1p``), placed as a macro
   * - Secondary (``STORE_SECONDARY``)
     - 3,607
     - 113 (``SECONDARY_WORDS``)
     - 23
     - Flops

Both stores are filled at once after every reset, each by its own sequencer.
A sequencer first writes zero to every word, one word per cycle. It then
visits x = 1 to (N − 1) / 2 and sets bit x² mod N by read-modify-write, with
the read in one cycle and the write of the read word with that bit set in the
next, because the RAM has no write mask. The square is formed incrementally,
with adds and one conditional subtract only: from x² mod N the sequencer adds
2x + 1 and subtracts N if the sum is N or more (2x + 1 itself stays below N).
Every nonzero quadratic residue is reached this way, since x and N − x have
the same square.

.. list-table::
   :header-rows: 1

   * - Store
     - Clear
     - Set
     - Done after
   * - Primary
     - 321 cycles
     - 5,121 × 2 cycles
     - 10,563 cycles
   * - Secondary
     - 113 cycles
     - 1,803 × 2 cycles
     - 3,719 cycles

``ready`` rises when both stores are done, with the 10,563rd rising clock
edge at which ``rst_n`` is high. A reset in the middle of the fill restarts it
from the clear step, and ``ready`` is low from the first edge with ``rst_n``
low until the fill completes again.

Read ports
----------

``kg_codegen`` has a ``kg_code_rd_if.server`` port with ``NUM_CLIENTS``
clients for the lanes, a second ``kg_code_rd_if.server`` port with one client
for the acquisition replica, and a ``kg_sec_rd_if.server`` port for the
synchronizer. The core sets ``NUM_CLIENTS`` to the number of lanes, and client
i is lane i. The arbiter sees K = ``NUM_CLIENTS`` + 1 clients, with the
replica as client K − 1 (7 clients in survey, 3 in lite).

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Direction
     - Meaning
   * - ``NUM_CLIENTS``
     - parameter
     - Number of read clients (default 1)
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous reset
   * - ``code_rd``
     - ``kg_code_rd_if.server``
     - Read port of the lanes
   * - ``acq_rd``
     - ``kg_code_rd_if.server``, one client
     - Read port of the acquisition replica
   * - ``sec_rd``
     - ``kg_sec_rd_if.server``
     - Synchronizer read port on the secondary store
   * - ``ready``
     - out
     - Both stores are filled

The signals of the lane port are these. The replica port has the same
signals for its single client, with its own ``gnt``, ``rvalid`` and
``rdata``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction at the server
     - Meaning
   * - ``req[i]``
     - in
     - Client i asks for one word
   * - ``store[i]``
     - in
     - ``STORE_PRIMARY`` or ``STORE_SECONDARY``
   * - ``addr[i]``
     - in
     - Word index, below 321 (primary) or 113 (secondary)
   * - ``gnt[i]``
     - out
     - The request of client i is taken in this cycle
   * - ``rvalid[i]``
     - out
     - ``rdata`` holds the word for client i
   * - ``rdata``
     - out
     - Read word, shared by all clients
   * - ``ready``
     - out
     - Both stores are filled (also the ``ready`` output of ``kg_codegen``)

A client raises ``req`` with ``store`` and ``addr`` and must hold all three
until ``gnt``. It may present its next request in the cycle after the grant.
The server grants at most one request per cycle, for either store, and none
while ``ready`` is low. ``rvalid[i]`` is high exactly 2 cycles after
``gnt[i]``, with the word in ``rdata``. Any address at or above the store's
word count returns an undefined word.

Grants rotate over all K clients, the replica included. A pointer names the
client with the highest priority, and the grant goes to the first requesting
client at or after the pointer, in increasing index order with wrap. After a
grant the pointer moves to the client after the one granted. Reset sets the
pointer to client 0. A client that holds a request is therefore granted within
K cycles once ``ready`` is high.

A primary and a secondary read are never granted in the same cycle, so the
two ports together deliver one word per cycle. The replica normally reads the
primary store, and it may read the secondary store in the same way as a
lane.

Synchronizer port
~~~~~~~~~~~~~~~~~

The synchronizer port reads the secondary store only, through its own read
multiplexer on the flops, so it is never refused and never delays the other
clients.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction at the server
     - Meaning
   * - ``en``
     - in
     - Read the word at ``addr``
   * - ``addr``
     - in
     - Word index, 7 bits, below 113
   * - ``rdata``
     - out
     - The word, valid in the cycle after ``en``
   * - ``ready``
     - out
     - Both stores are filled

A read in a cycle with ``en`` high returns the word in ``rdata`` in the next
cycle. ``rdata`` holds its value in cycles that follow a cycle without
``en``. You must not raise ``en`` while ``ready`` is low or with an address
of 113 or more. The checker asserts both, and the port returns zero for such
an address.

Code fetch
----------

``kg_code_fetch`` serves the eight channel slots of one lane. A slot is
loaded with a channel's three codes and its starting chip and secondary
index. From then on the lane looks up the slot's chip index and secondary
index, and the fetch answers from its buffers.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous reset
   * - ``rd_req``, ``rd_store``, ``rd_addr``
     - out
     - Request to the code read port (one client of ``kg_code_rd_if``)
   * - ``rd_gnt``, ``rd_rvalid``, ``rd_data``
     - in
     - Grant, return and read word of that client
   * - ``store_ready``
     - in
     - ``ready`` of the code generator
   * - ``load_valid``, ``load_ready``
     - in, out
     - A load is taken in a cycle where both are high
   * - ``load_slot``
     - in
     - Slot to load (0 to 7)
   * - ``load_chip``, ``load_sec_idx``
     - in
     - Chip index n (below 10,230) and secondary index (below 1,800)
   * - ``load_data_code``, ``load_pilot_code``
     - in
     - w and p of the data and pilot primary codes (``primary_code_t``)
   * - ``load_sec_code``
     - in
     - w and p of the secondary code (``secondary_code_t``)
   * - ``look_valid``
     - in
     - A lookup in this cycle
   * - ``look_slot``, ``look_chip``, ``look_sec_idx``
     - in
     - Slot, chip index n and secondary index s of the lookup
   * - ``chip_valid``
     - out
     - Result of the lookup made 2 cycles earlier
   * - ``data_chips``, ``pilot_chips``
     - out
     - Bits 2, 1, 0 are C(n + 1), C(n), C(n − 1) of the data and pilot codes,
       with n ± 1 taken modulo 10,230
   * - ``sec_chip``
     - out
     - Secondary chip C(s)
   * - ``chips_ok``
     - out
     - 1 when the buffers held every chip of the result

The fetch latency is 2 cycles (``FETCH_LATENCY``). ``chip_valid`` is high
exactly 2 cycles after ``look_valid``, with the result of that lookup. A
lookup of a slot that has not been loaded since reset returns ``chips_ok`` =
0. With ``chips_ok`` = 0 the chip outputs carry no meaning.

Loading
~~~~~~~

``load_ready`` is low during reset and while ``store_ready`` is low. After a
load it is low for 384 cycles (``LOAD_GAP``), counting the cycle after the
load as the first, and it stays low beyond that while any slot of the fetch is
still filling (see below). A load replaces everything the fetch knew about the
slot, including reads still in flight for it. The first lookup of a loaded
slot may come 144 cycles (``LOAD_WAIT``) after the load, and must not come
earlier. Its chip index is ``load_chip`` or the next chip, and its secondary
index is ``load_sec_idx`` or the next one.

Lookups
~~~~~~~

The fetch keeps, for each slot, the last chip index n\ :sub:`c` and secondary
index s\ :sub:`c` (set by the load and by every lookup). A lookup *steps* the
chip index when it names n\ :sub:`c` + 1 (10,229 steps to 0), holds it when it
names n\ :sub:`c`, and *jumps* otherwise. The secondary index steps, holds or
jumps in the same way (1,799 steps to 0).

``chips_ok`` is 1 for every lookup that obeys the following rules, and you
can treat a 0 as a design fault:

* the lookup comes ``LOAD_WAIT`` cycles or more after the slot's load;
* lookups of one slot are at least ``CYCLES_PER_SAMPLE`` cycles apart (8
  survey, 20 lite), and the fetch takes at most one lookup per cycle;
* the chip index never jumps, and steps at most once in any 8 consecutive
  lookups of the slot;
* the secondary index steps at most once in any 8 consecutive lookups of the
  slot, or jumps.

The step limit means a code rate of at most 1/8 chip per sample, well above
any signal (1/40 nominal in survey, 1/16 in lite).

A secondary jump is how the lane applies a secondary offset. The fetch
restarts that slot's secondary buffers at the new index and refills them in
the normal round-robin order. Until both hold more than 64 values again,
``chips_ok`` covers the primary chips only, and ``sec_chip`` is the chip when
the buffers hold it and 0 when they do not. ``sec_chip`` is correct again for
every lookup that comes 8,192 cycles or more after the jumping lookup. The
lane applies an offset long before the next dump, so this delay does not
reach a dump event.

A chip-index jump breaks the rules. The fetch gives ``chips_ok`` = 0 for it,
restarts the slot's primary buffers at the new chip, and gives ``chips_ok`` =
1 again once they are filled, as after a load. A lookup that comes before
``LOAD_WAIT`` has passed may also get ``chips_ok`` = 0. It still steps the
slot's indices, and the slot recovers by itself once its buffers have
filled.

Buffers and refill
~~~~~~~~~~~~~~~~~~

Each slot has six *streams*, one per pointer: data a and b, pilot a and b,
secondary a and b. A stream is a buffer of up to 96 chip-ordered values of
L, starting at chip n\ :sub:`c` − 1 (primary) or s\ :sub:`c` (secondary),
together with the pointer and chip index of the next value to fetch. A lookup
that steps shifts the slot's buffers by one. The chips of a lookup are the
XOR of the a and b buffers.

A refill reads the word that holds the fetch pointer and appends its bits
from that pointer on, up to whichever comes first: the end of the word, the
end of the store (pointer N − 1) or the end of the code period (chip 10,229
or 1,799). After the end of the store the pointer continues at 0, and after
the end of the period at the reload value of the code epoch. A stream asks
for a refill when its buffer holds 64 values or fewer and it has no read in
flight.

The fetch issues one refill request at a time through its client port and may
present the next in the cycle after a grant. It picks the stream to serve in
round-robin order over its 48 streams, except that *filling* streams come
first. A load makes all six streams of its slot filling, and a chip-index
jump the four primary ones. A stream stops filling once it holds more than 64
values, and ``load_ready`` stays low while any stream of the fetch is
filling. Among the filling streams, those that hold too few values for a
lookup (fewer than 4 primary or 2 secondary) come first. Secondary streams
restarted by a secondary jump are not filling and wait their turn.

Pipeline
~~~~~~~~

The fetch classifies a lookup in the cycle in which ``look_valid`` is high.
It compares the indices with the slot's n\ :sub:`c` and s\ :sub:`c` as the
following cycle will see them, so a load or a lookup of the same slot in that
cycle is taken into account. The decision is registered, and in the next cycle
the fetch shifts or restarts the slot's buffers and forms the chips, which it
registers onto its outputs.

A refill passes through the choice of a stream, the plan of the read, the
request, two return stages and the landing in the buffer. Every stream
receives a registered copy of the shift and landing selects, one bit per slot,
because each select drives about a hundred buffer bits. The copies are made in
the stage before they are used, so neither the 2-cycle latency nor the
4 cycles from a grant to the buffer depend on them.

Refill bound
~~~~~~~~~~~~

The bound below shows that a buffer never runs dry under the lookup rules,
with all K clients of the arbiter requesting (K = 7 in survey, 3 in lite).

* A presented request is granted within K cycles, and its values are in the
  buffer 4 cycles after the grant. At most 3 requests of the fetch are ahead
  of a newly chosen stream.
* A stream that starts asking is served after at most 47 other streams, each
  once, plus the filling requests of loads. A load causes at most 30 filling
  requests (5 per stream), and the ``LOAD_GAP`` of 384 cycles lets at most 3
  loads fall into any wait. The wait is therefore at most
  W = (3 + 47 + 3 × 30) × K + 7 = 987 cycles for K = 7.
* In W cycles a slot's chip index steps at most 16 times (at most once per 64
  cycles in survey, once per 160 in lite).
* A refill appends 32 values unless it starts inside a word or ends at the
  end of the store or of the period. At most three such short refills come
  in a row, around the code epoch, and together they append at least 5
  values.
* A stream asks at 64 values. In the worst case it then gets three short
  refills and a full one, each after a wait of W, and holds at least
  64 − 4 × 16 + 5 = 5 values before the full one lands. A lookup needs 3.

A stream enters this steady state when it first holds more than 64 values,
which for a filling stream ends its filling and for a restarted secondary
stream ends the slot's secondary resynchronization. Before that, a load is
covered by ``LOAD_WAIT``: the 16 most urgent filling requests (3 per primary
stream, 2 per secondary stream) are served first and land within
(3 + 16) × K + 9 cycles. That is 66 cycles in lite and 142 cycles in survey
(K = 7), both within the 144 cycles of ``LOAD_WAIT``. The code generator tests
run the worst case, with every lane loading at once and the replica asking on
every cycle, and see no lookup with ``chips_ok`` low.

Verification
------------

The code generator testbench (``dv/unit/codegen``) checks every returned word
against Legendre sequences computed in the testbench. In every fetch test the
replica port asks for a random word on every cycle and the synchronizer port
reads a random secondary word on every cycle, both checked, while the lanes'
fetches run their lookups, so the lanes see the worst arbitration. The store
test also checks the grant order over the two lanes and the replica against a
model of the round robin. The bound checkers assert the grant rules, the
2-cycle return, the synchronizer port rules and ``chips_ok`` for every lookup
that keeps the rules. The stream checkers also assert that each shift and
landing select names at most one slot.

.. list-table::
   :header-rows: 1

   * - Test
     - Survey
     - Lite
   * - ``codegen_store``
     - pass (both simulators)
     - pass (both simulators)
   * - ``codegen_fetch_points``, ``_sweep_w``, ``_sweep_p``, ``_stress``,
       ``_jump``, ``_period``
     - pass (both simulators)
     - pass (both simulators)

These results are for seeds ``amber`` and ``birch``.
