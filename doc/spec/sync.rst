Secondary-code synchronizer
===========================

The synchronizer (``kg_sec_sync``) finds where a channel sits in its 1,800-chip
pilot secondary code. The loop engine sends it N pilot prompt signs from
consecutive 10 ms epochs together with the secondary index that the channel
believed the first of them had. The synchronizer scores all 1,800 cyclic
offsets of the code against the signs, in both polarities, and returns the
best offset and polarity with its score and the runner-up's score. The loop
engine adds the offset to the channel's secondary index and sets the polarity
bit, as described in the loop engine's section on secondary-code
synchronization.

The code is streamed from the secondary Legendre store through the
synchronizer's own port on the code generator, one chip per cycle, into an
N-bit window. Every cycle the window is compared with the signs by a pipelined
popcount of their agreement, so one offset is scored per cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``QUEUE_DEPTH``
     - parameter
     - Requests held in the input queue (default 4)
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous reset
   * - ``requests``
     - ``kg_stream_if.sink``, ``sync_req_t``
     - Requests from the loop engine
   * - ``results``
     - ``kg_stream_if.source``, ``sync_result_t``
     - Results to the loop engine
   * - ``sec_rd``
     - ``kg_sec_rd_if.client``
     - Read port on the secondary store of the code generator
   * - ``cfg``
     - in, ``loop_global_cfg_t``
     - ``sync_threshold`` and ``sync_margin`` are used

Both streams transfer in a cycle where ``valid`` and ``ready`` are high.
``requests.ready`` is low while ``rst_n`` is low and while the queue is full.
``results.valid`` is low in reset, and a result is held unchanged until it is
taken.

Request and result
------------------

.. list-table::
   :header-rows: 1

   * - Request field
     - Meaning
   * - ``channel``, ``gen``
     - Returned unchanged in the result
   * - ``sec_code``
     - w and p of the channel's secondary code
   * - ``count``
     - N, the number of signs, 1 to 128. 0 is taken as 1 and values above 128
       as 128
   * - ``start_idx``
     - Secondary index s\ :sub:`0` that the channel gave the epoch of sign 0,
       0 to 1,799. A value of 1,800 or more is reduced by 1,800
   * - ``signs``
     - Bit i is the sign of the pilot prompt in the epoch with index
       s\ :sub:`0` + i (mod 1,800), 1 for positive. Bits i ≥ N are ignored

.. list-table::
   :header-rows: 1

   * - Result field
     - Meaning
   * - ``channel``, ``gen``
     - Those of the request
   * - ``found``
     - ``best_score`` ≥ ``sync_threshold`` and ``best_score`` −
       ``second_score`` ≥ ``sync_margin``
   * - ``offset``
     - The offset o of the best score, 0 to 1,799
   * - ``polarity``
     - 1 when the best score is an inverted one
   * - ``best_score``, ``second_score``
     - The best score and the highest of all the other scores

Scores
------

The code chip c(k) of secondary index k is C(k; w, p) of the code generator's
section, and chip 0 stands for a positive sign and chip 1 for a negative one,
as in the lane. For offset o the upright score A(o) counts the signs i < N
that agree with the chip at index (s\ :sub:`0` + i + o) mod 1,800, and the
inverted score is N − A(o). There are thus 3,600 scores, two per offset.

The best score is the largest of the 3,600. When several are equal, the one
with the lowest offset wins, and at one offset the upright score wins over the
inverted one. ``second_score`` is the largest score after the best one is
taken out, so it equals ``best_score`` whenever the best is not unique, and
``found`` is then clear for any ``sync_margin`` above 0. The offset is
independent of the time the search takes, because it is relative to
``start_idx``, so the loop engine adds it to the channel's secondary index
modulo 1,800.

``sync_threshold`` and ``sync_margin`` are read when the search ends. You
should change them only while no request is queued or in progress.

Operation
---------

Requests are queued in arrival order and served one at a time, and results
leave in the same order. The synchronizer never drops a request and passes
stale generations through, because the loop engine discards stale results. A
request is searched only after the code generator's ``ready`` is high, so a
request taken right after reset waits for the store fill.

A search streams the chips c(s\ :sub:`0`), c(s\ :sub:`0` + 1), ... through
1,800 + N − 1 chips, wrapping from index 1,799 to 0 as often as needed. The
two Legendre pointers a and b of the code step with the chips and reload at
the wrap, exactly as in the lane's code fetch. Each pointer has a 64-bit
buffer that is refilled by word reads through ``sec_rd``. A read is cut at the
end of the word, the end of the store and the wrap of the code. One read is
issued per cycle at most, for the pointer with fewer bits held, and a pointer
asks when it holds 32 bits or fewer and has no read in flight. The window takes
a chip only when both buffers hold one, so a short read delays the search by a
cycle and never corrupts it.

A search takes at most 1,800 + N + 24 cycles from the cycle in which the
request is taken by an idle unit to the cycle in which the result is valid,
when results are taken at once.

Reset
-----

A reset clears the queue, abandons any search and drops any result not yet
taken. The request port accepts a request in the first cycle after reset. The
unit has one clock domain, so no other reset affects it.

Assertions
----------

``kg_sync_chk`` is bound to every instance. It asserts that no transfer is
accepted in reset, that a held result is stable, that store reads come only
after ``ready`` and inside the store, that neither pointer buffer holds more
than 64 bits, that exactly 1,800 + N − 1 chips are fed, that the scores stay
within N and in order, and that a search ends within 1,800 + 128 + 256 cycles
while its result can be taken.

Verification
------------

The testbench (``dv/unit/sync``) runs a real code generator with every lane's
code fetch looking up random channels and the replica port reading a random
word on every cycle, so the synchronizer searches while all other clients
read the stores. A reference model in the testbench computes every score as a
correlation of ±1 signs with ±1 chips from its own Legendre sequence, and
every result field is compared. The signs are made from a random true offset
and polarity, with a random share of them flipped.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``sync_random``
     - 60 requests in batches of three, random (w, p), offsets, polarities,
       N (the first of each batch 128) and flip rates of 0, 5, 15, 30 and
       50 %, random thresholds and margins, results taken on 70 % of cycles
   * - ``sync_corners``
     - N = 128 from index 1,799 in both polarities, a window across chip
       1,799, p = 3,607 with w = 1,803, p = 1 with w = 1, a pointer at the end
       of the store, N = 1 and 2, counts of 0 and 200, a start index of
       2,000, thresholds at and above N, and the search time of each
   * - ``sync_queue``
     - Ten requests from ten channels while results are held back, so the
       request port must stall, then results taken on 20 % of cycles and
       checked in order
   * - ``sync_reset``
     - Reset in the middle of a search with a second request queued, no
       result from before the reset, and a request taken in the first cycle
       after it

All four tests pass in both builds under both simulators with seeds
``amber`` and ``birch``. The longest search measured was 1,800 + N + 17
cycles.
