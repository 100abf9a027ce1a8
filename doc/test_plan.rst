Test plan
=========

The unit is verified against the interface specification by the
transaction-level model in ``dv/model`` and the top-level harness in
``dv/tb``, which checks every response, every register-file write, every bus
byte and the final memory. The scoreboard, the address check, the reorder
buffer and the instruction decoder also have testbenches of their own in
``dv/unit``, and every unit carries bound checkers from ``dv/sva`` in every
simulation. ``dv/tb/README.rst`` lists the top-level tests and what each one
covers, and ``make test`` runs all of them.

Generated programs are also run on Spike and replayed through the harness,
and every register write, the vector CSRs, the flags and the final memory
are compared with Spike's (``dv/golden/README.rst``). Each instruction class
joins that sweep in the landing that builds it.

Planned cases
-------------

The cases below belong to parts that are not built yet. Their rules are in
the interface specification or the architecture, and each becomes a test in
the landing that builds its part.

.. list-table::
   :header-rows: 1

   * - Case
     - Expected outcome
     - Part
   * - ``vfwcvt.f.xu.v``, ``vfwcvt.f.x.v`` at e16 m1, and ``vfncvt.x.f.w``,
       ``vfncvt.xu.f.w`` and their ``rtz`` forms at e16
     - legal, because the floating-point operand is binary32; the sweep of
       FP instructions also covers SEW 16 for these conversions
     - FP lanes
   * - ``vfredusum.vs`` chained behind a running ``vfmul.vv`` in a dot
       product loop, two iterations
     - the reduction starts after the older ``vfmul`` has left the FP lanes,
       and the next ``vfmul`` waits only for the older reduction; no
       deadlock
     - FP lanes, permute pipe
   * - ``vsetivli t0,0,e32,m1`` then ``vfirst.m a0,v0``, ``vcpop.m`` and
       ``vmv.x.s``
     - scalar results -1, 0 and element 0, with no register write
     - permute pipe
   * - ``vcompress``, reductions, ``viota``, ``vcpop.m``, ``vfirst.m`` and
       ``vmsbf/sif/sof`` with vstart not 0
     - illegal instruction
     - permute pipe
   * - ``vluxei32.v`` at m8 with random indices over 64 KB
     - at least 0.5 elements per cycle
     - indexed loads
