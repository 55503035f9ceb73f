Formal proofs
=============

The formal proofs run SymbiYosys on the RTL at LANES = 4. Each proof has a
harness in ``dv/formal`` that instantiates the design, leaves every input
free and states the properties as immediate assertions over history
registers kept in the harness. The first edge of every run is a datapath
reset (in the commit proof also a register reset). Registers without a reset
start from any value. The stream and commit harnesses include the same
instance of ``trg_top`` with its output nets and the flag of the first edge
from ``dv/formal/trg_formal_top.svh``, and each states its own reset
assumption. ``make formal`` runs every proof and fails unless every task ends
in PASS, so a time-out, an error or an induction that does not close fails
the target.

All proofs are unbounded. The k-induction runs close at the stated depth
because the harness also asserts the content of every register stage of the
lines involved (its valid bit and its tag, sequence number, superframe flag or
symbols). These stage assertions are checked like the others.

.. list-table::
   :header-rows: 1
   :widths: 14 18 40 14 14

   * - Proof
     - Design
     - Properties
     - Engine
     - Run time
   * - ``delay``
     - ``trg_delay`` and ``trg_valid_delay`` at DEPTH = 9, 22, 68 and 69
     - Delay-line ordering, no word lost or duplicated
     - smtbmc yices, k-induction, depth 3
     - 15 s
   * - ``stream``
     - ``trg_top``
     - Latency, order and numbering of words at every unit boundary and at
       the output, superframe flag, input symbols at the interpolation input
     - smtbmc yices, k-induction, depth 2
     - 26 s
   * - ``commit``
     - ``trg_top``
     - Commit only at an accepted superframe start, the set the word
       carries, reset cases, request bit, start-up timing, taps handed to
       the jump engine
     - smtbmc yices, k-induction, depth 3
     - 18 s

Run times are wall-clock times of one ``make formal`` run (59 s in all) on a
shared machine and include the Yosys front end. The delay proof runs its five
depths two at a time.

Delay lines
-----------

The harness feeds the data line with the count of accepted words since the
datapath reset, so each word carries its own number, and feeds the valid
line with a free ``in_valid``. The depths are those of the ingress payload
line (9) and of the word delay lines of interpolation (69), blind phase
search (22), slip records (69) and the output flags (68) at LANES = 4.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Statement
   * - ``a_latency``
     - The output valid is the input valid delayed by exactly DEPTH clocks,
       and a reset clears every word inside.
   * - ``a_order``
     - Every valid word that leaves carries the count of the words that left
       before it since the reset.
   * - ``a_in_flight``
     - The newest word inside the line, or the last to leave, is the last
       word accepted. With the stage assertions, which give each word inside
       the tag of the word ahead plus one, the words accepted and not yet
       left are exactly those inside the line, in order.

Together these state that every accepted word leaves once, in order,
exactly DEPTH clocks after it entered.

Streaming path
--------------

The harness drives ``trg_top`` with free stream, APB and reset inputs, so
mode commits and register writes under traffic are included. A word is
accepted when ``rst_n`` and ``in_valid`` are high, and gets the count of
earlier accepted words as its expected sequence number.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Statement
   * - ``a_out_valid``
     - ``out_valid`` is ``in_valid`` delayed by LATENCY = 172 clocks, and
       words inside at a datapath reset never appear.
   * - ``a_out_sof``
     - ``out_sof`` is ``in_sof`` of the word.
   * - ``a_bound_valid``
     - At each unit boundary the valid is the input valid delayed by the
       stage of the boundary: raw word (11), coarse word (80), fine word
       (102), slip records (171) and output flags (170).
   * - ``a_bound_seq``
     - Every valid word at a boundary carries the sequence number of the
       word accepted that many clocks earlier.
   * - ``a_seq_count``
     - The sequence number given at the input counts accepted words from 0
       after the datapath reset.
   * - ``a_raw_sym``
     - The symbols of every valid raw word are the input symbols of the
       word.

The sequence number is carried by the word through every unit, so these
properties state that every accepted word passes each boundary and the
output exactly once, in order, at the fixed latency.

To keep the model small, the pilot estimator, the frequency loop, the
register file and the LFSR logic of the ingress unit are cut out and their
outputs replaced by free values. The properties hold for any values that
these units produce, so the abstraction can hide no failure of them.

Commit
------

The harness drives ``trg_top`` with free APB, stream and reset inputs and
keeps its own commit request bit, set by a completed write of 1 to
CTRL.COMMIT, cleared by the register file reset one edge after ``presetn``
and by a commit, and kept through a datapath reset. It also counts the edges
since the last register file or datapath reset, and marks the edges at which
the master keeps to the APB4 protocol. The active set is
the active mode registers with both LFSR seeds. The register file reset lands
at the second edge, so the request bit is compared from then on.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Statement
   * - ``a_commit_word``
     - trg_ingress commits the word in its input register exactly when that
       word was accepted as a superframe start, the request is set and the
       start-up after the last reset is over.
   * - ``a_word_set``
     - A word leaving the input register carries the shadow set if it
       committed and the active set otherwise.
   * - ``a_commit_copy``
     - After an edge at which a committed word is in the input register and
       ``rst_n`` is high, the active set equals the shadow set from before
       the edge.
   * - ``a_commit_only``
     - Outside a datapath reset, the active set changes only at such an
       edge.
   * - ``a_reset_default``
     - After an edge with ``rst_n`` low the active set holds the defaults.
   * - ``a_request_state``
     - The request bit of the register file equals the harness request bit,
       so a datapath reset leaves a pending request pending, also one whose
       superframe start was accepted at the edge before.
   * - ``a_tables_ready``
     - TABLES_READY, as trg_ingress and trg_csr each form it, is 1 exactly
       from four edges after the last register file or datapath reset.
   * - ``a_taps_next``
     - After an edge at which the master kept to the protocol, the shadow
       taps equal the taps that trg_csr handed to the jump engine before
       that edge. The master keeps to the protocol when a transfer left
       open at the edge before is in its access phase with the same
       address, direction, data and strobes, and ``penable`` is low
       otherwise.

Fault checks
------------

Each proof was run against copies of the RTL with a one-line fault, in
bounded mode and without the stage assertions, so that a failure comes with
a trace from reset and lands on one of the assertions above. The step is the
clock at which the first assertion failed. Each fault was found.

.. list-table::
   :header-rows: 1
   :widths: 12 40 30 18

   * - Proof
     - Fault
     - Failed assertion
     - Step
   * - delay
     - ``trg_delay``: the shift loop stops one stage short
     - ``a_order``
     - 10
   * - delay
     - ``trg_valid_delay``: the first stage keeps its value
     - ``a_in_flight``
     - 3
   * - stream
     - ``trg_ingress``: ``valid_s2`` keeps its value
     - ``a_bound_valid`` (raw word)
     - 13
   * - stream
     - ``trg_ingress``: ``raw.seq`` taken from the delay line input
     - ``a_bound_seq`` (raw word)
     - 12
   * - stream
     - ``trg_ingress``: the sequence number steps by 2
     - ``a_seq_count``
     - 2
   * - stream
     - ``trg_ingress``: the two polarizations swapped in ``word_s2.sym``
     - ``a_raw_sym``
     - 12
   * - stream
     - ``trg_interp``: the valid line drops a word followed by a gap
     - ``a_bound_valid`` (coarse word)
     - 81
   * - stream
     - ``trg_comp``: ``out_valid`` loaded from ``valid_last`` during reset
     - ``a_out_valid``
     - 1
   * - stream
     - ``trg_comp``: ``out_sof`` not gated by ``valid_last``
     - ``a_out_sof``
     - 2
   * - commit
     - ``trg_ingress``: commit without a request
     - ``a_commit_word``
     - 5
   * - commit
     - ``trg_ingress``: commit during the start-up
     - ``a_commit_word``
     - 3
   * - commit
     - ``trg_ingress``: superframe flag taken without the valid bit
     - ``a_commit_word``
     - 5
   * - commit
     - ``trg_ingress``: the commit word carries the active set
     - ``a_word_set``
     - 6
   * - commit
     - ``trg_csr``: X seed committed from the Y shadow seed
     - ``a_commit_copy``
     - 6
   * - commit
     - ``trg_csr``: datapath reset loads the shadow set
     - ``a_reset_default``
     - 1
   * - commit
     - ``trg_csr``: commit taken while ``rst_n`` is low
     - ``a_request_state``
     - 6
   * - commit
     - ``trg_csr``: request reset by ``presetn`` directly
     - ``a_request_state``
     - 3
   * - commit
     - ``trg_lfsr_jump``: ready after three clocks
     - ``a_tables_ready``
     - 5
   * - commit
     - ``trg_csr``: taps handed on only in the access phase
     - ``a_taps_next``
     - 3

Not proved
----------

The proofs cover LANES = 4 only. They do not cover the symbol values after
the interpolation input, the pilot marks, the lock and slip flags, the
counters or the read path of the registers, which the top-level tests check
against the bit-true model. The commit properties also stand as concurrent
assertions in ``trg_csr_sva``, which the simulations run. The streaming
properties are checked in simulation by the scoreboard, not by concurrent
assertions.
