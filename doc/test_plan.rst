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

Strided, indexed and segment accesses
-------------------------------------

Each case below is a top-level test in ``dv/tb/tests.txt``. The model gives
the expected registers, bytes and responses. The harness also checks that
the AR and W beats of every strided, indexed and segment access carry its
fields in element order and then field order, ordered and unordered
indexed alike, that each read transfer moves exactly one field or sixteen
active bytes of one access, that each W beat strobes only whole fields of
one access, and that a byte is not read again while its earlier read is outstanding,
within one load as well.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected outcome
   * - ``segment_restart``
     - ``vlseg8e8.v`` to ``vlseg8e64.v`` at m1 with one segment straddling
       a 4 KB page that faults, the matching ``vsseg8`` stores across
       another such page, and a ``vlsseg4e16.v`` and a ``vsoxseg3ei32.v``
       whose later fields land on such a page; each page is mapped after the
       trap and the instruction is dispatched again
     - the trap reports the straddling segment as vstart and its first
       field on the faulting page as tval, and the restart accesses exactly
       the remaining active segments
   * - ``ff_element``
     - ``vle8ff.v`` to ``vle64ff.v`` with element 37 (element 20 at e64)
       first on a faulting page, then the same load with element 0 on it,
       masked and unmasked, and ``vlseg2e8ff.v`` in both places
     - vl is trimmed to 37 with a done response and a younger ``vadd``
       uses it, while the element-0 fault traps with vstart 0 and leaves vl
   * - ``stride_x0``
     - ``vlse`` and ``vsse`` with rs2 = x0 at every EEW and LMUL, masked
       and unmasked, with vstart, and two-field strided segments
     - one access per active element, the store leaving the highest active
       element in memory
   * - ``stride_zero_reg``
     - the same program with the stride in x13 holding zero
     - as for rs2 = x0
   * - ``stride_negative``
     - the same program with strides of -1 to -8 elements, then translated
       strided accesses that cross 4 KB pages downwards
     - elements at base + i x stride, in element order
   * - ``index64_sew8``
     - ``vluxei64``, ``vloxei64``, ``vsuxei64`` and ``vsoxei64`` at e8 with
       LMUL 1, 1/2, 1/4 and 1/8 (index EMUL 8, 4, 2 and 1), then
       ``vluxei64.v`` at e8 m2 and an index group at v20 with EMUL 8
     - every 64-bit index is used whole, and the last two are illegal
       instructions
   * - ``index_duplicates``
     - ``vsuxei`` with indices folded onto a few addresses at five SEW and
       index EEW pairs, then ``vle`` and ``vluxei`` of those bytes
     - memory keeps the highest active element of each address, and both
       loads return it only after the store's B responses
   * - ``index_order``
     - ordered and unordered indexed loads and stores, and ordered indexed
       segments, with indices over four lines, at random SEW, LMUL and index
       EEW, masked at random, under random and fixed memory
     - AR and W beats in element order
   * - ``segment_field_fault``
     - unit-stride, strided and indexed segment loads and stores whose
       fault is at field 1 or 2 of a segment, each load followed by a
       whole-register store of its fields
     - no field of the faulting segment is read, written or stored, and
       vstart is its segment index
   * - ``index_empty_body``
     - indexed loads and stores with vl = 0 or vstart at or past vl, at
       random SEW, index EEW and nf, behind loads of other registers
     - no access and no register write, vstart 0 afterwards, and no hang
   * - ``segment_chain``
     - ``vlseg2e32.v`` to ``vlseg4e32.v`` at e32 m2 from a quiet unit,
       each followed by a ``vadd.vv`` that reads the last field, against the
       fixed 24-cycle memory
     - the ``vadd`` writes its first EG before the load writes its last
   * - ``vluxei32_rate``
     - three ``vluxei32.v`` at m8 with random indices over 64 KB, back to
       back from a quiet unit, against the fixed 24-cycle memory
     - at least 0.5 elements per cycle between the first and the last
       register-file write of the three loads
   * - ``stride_coalesce``
     - ``vlse`` and ``vsse`` at EEW 8 to 64 and m8 with a stride of one
       element, from line-aligned bases, unmasked
     - one AR burst and one AW burst per 64-byte line, four of each per
       access
   * - ``random_access``, ``random_access_xlate``,
       ``random_access_errors``, ``reset_access``
     - the generated programs of ``random``, ``random_xlate``,
       ``random_errors`` and ``reset_traffic`` with strided, indexed,
       segment and fault-only-first segment accesses mixed in, every EEW,
       nf 2 to 8, fractional LMUL to 8, vl 0 to VLMAX, masked and unmasked
     - as the model gives

The address check testbench mixes strided accesses, ordered and unordered
indexed accesses, and unit-stride, strided, indexed and fault-only-first
segments into half of its random instructions. It expects one piece per
field in element order, accepts a request that joins consecutive pieces of
one line whose bytes do not overlap, and accepts the end of an instruction
either on its last piece or on an empty request after it. Every field of a
segment is checked before any piece of it, so a fault at a later field
sends nothing of that segment. The destination offset of these requests is
not checked, because the specification leaves its encoding to the unit.

For indexed accesses the testbench plays the scoreboard and the register
file. Each EG of the index group is ready after a random delay, a read is
granted in seven cycles of ten and its data arrives in the next cycle. The
unit must check an index EG, and see it ready, before it reads it, must
stay within the index group, and must never read an EG below the index
progress it has reported. The run fails when no segment is split by a page,
no later field faults or no index EG is read. ``+unit_only`` leaves out the
new accesses.

``+index_vstart`` adds indexed accesses with vl = 0 and a vstart past the
index group, which the dispatch unit never sends to the address check.
An earlier address check read an index EG outside the group for them (for
example ``Vtb_adr +seed=3 +index_vstart``). Seeds 1 to 6 pass now, but
``make test`` still leaves this option out.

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
