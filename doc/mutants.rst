==================
Wryneck-PF Mutants
==================

1. Design
=========

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line faults in the
RTL. Every row is a deliberate test fault. It gives the file and the line, the
operator, whether the line is control or data logic, the make target of the
unit test that is expected to catch it, and the old and the new text. A fault
is applied only to a copy of the tree and is never part of the product.

The lines were drawn once with ``shuf`` across the units by
``scripts/mutant_draw.py``, which applies the first operator of its fixed list
that fits the line. Later draws only add rows, and ids are never reused. A row
leaves the table only when its line is gone or the mutant does not build.

2. Operation
============

``make mutants`` runs ``scripts/mutants.sh`` with ``build/mutants`` as its
folder. The script first checks that the tree compiles with slang. For every
row it then copies the tracked and untracked files of the tree into a folder
of its own, replaces the old text on the line nearest the recorded line
number, compiles the copy with slang and runs the row's test in it. A row
whose test passes and that has an entry in ``dv/mutants/equiv.tsv`` is then
checked for equivalence with eqy (section 3). The script accepts the
variables below.

======================== ======= ==============================================
Variable                 Default Meaning
======================== ======= ==============================================
``MUTANT_JOBS``          4       copies built and tested at the same time
``MUTANT_TIMEOUT``       1200    wall-clock limit of one test, in seconds
``MUTANT_PROOF_TIMEOUT`` 1200    wall-clock limit of one eqy proof, in seconds
``MUTANT_PROOF_JOBS``    2       eqy partitions proved at the same time
``MUTANT_ONLY``          (all)   comma-separated ids to run
======================== ======= ==============================================

Each row ends with one of the statuses below. The target passes only when
every row is killed, proved equivalent or waived, and at most two rows are
waived.

==================== ======================================================
Status               Meaning
==================== ======================================================
``KILLED``           the test failed on the copy
``EQUIVALENT, eqy``  the test passed, and eqy proved the mutated unit
                     equivalent to the unit in the tree
``SURVIVED``         the test passed and no proof succeeded
``SURVIVED, waived`` the test passed, and ``dv/mutants/waived.tsv`` holds a
                     reason for the row
``GONE``             the old text is no longer in the file
``NOBUILD``          the copy does not compile
``TIMEOUT``          the test or the proof ran past its limit
==================== ======================================================

A failure to compile and a wall-clock time-out are never counted as kills.
The watchdog of a testbench, which counts cycles, is a kill.

3. Equivalence proofs
=====================

``dv/mutants/equiv.tsv`` names, for each row that is to be proved, the unit
to compare, its source files, the proof depth, the signals that must not be
matched by name and, where needed, reduced package sizes. The script writes an eqy configuration that reads the
unit from the tree as gold and from the mutated copy as gate with
``read_slang -D SYNTHESIS``, and proves every partition with the ``sat``
strategy and then, for the partitions left, the ``sby`` strategy
(``smtbmc bitwuzla``), both at the listed depth. The proof passes only when
eqy reports the designs equivalent. The rows proved this way are listed below.

===== ==================== =============================================== =====
Id    Unit                 Why the change is not observable                Depth
===== ==================== =============================================== =====
M10   ``wry_mdc_lookup``   ``tw_valid_q`` is read only together with       4
                           ``s1_first_q``, which is low after reset, and
                           both load on the first edge
M13   ``wry_rank``         ``>=`` and ``>`` give the same maximum          4
M22   ``wry_mdc_wb``       the extra iterations read past the last entry,  4
                           which is never pending
M23   ``wry_rank_matrix``  the extra key lies past the end of the array    4
                           and its write is discarded
M28   ``wry_pctab``        the extra reset writes lie past the end of the  4
                           PC table arrays and are discarded
===== ==================== =============================================== =====

For M10, ``tw_valid_q`` and ``s1_first_q`` are not matched, so that eqy
proves the outputs of the pair together by induction rather than each flop
alone. Its proof runs at the reduced sizes of the progress proofs (2 sets,
4 MSHRs, 2 writeback entries, 8 waiter slots), because at full size eqy did
not finish splitting ``wry_mdc_lookup`` into partitions within the limit.
Both sides are read with ``prep -flatten`` and ``opt_clean -purge``, and the
``sby`` strategy runs with ``xprop off`` because the x-propagation pass does
not accept memories.

4. Waivers
==========

Two rows are waived with a reason in ``dv/mutants/waived.tsv`` (``id``, tab,
reason). Both change a value that is free under the specification, so no
test can tell them apart from the tree and they are not equivalent either.

===== ============================ ==========================================
Id    Change                       Reason
===== ============================ ==========================================
M02   ``s1_evicted_q`` is set      the fill then takes the lowest invalid way
      after a walker eviction      it may use, which is the evicted way
      instead of a fill eviction   except after an invalidate walk of an
                                   unfenced partition clears a way with a
                                   training in flight. Both are legal victims
                                   and the row data is the same.
M11   an unused row candidate      neither the cut nor ``wry_rank`` reads the
      carries position 15          fields of an invalid candidate, and they
      instead of 0                 have no specified value
===== ============================ ==========================================

5. Changes to the table
=======================

The table was changed as listed below after the first run.

===== ======================================================================
Id    Change
===== ======================================================================
M02   moved to ``wry_mdc_lookup.sv`` when ``wry_mdc`` was split, with
      ``OP_FILL`` renamed to ``MDC_OP_FILL`` on the line
M04   moved to ``wry_mdc_lookup.sv`` in the split, where the way tag is now
      read as ``tags_now[w].tag``
M08   moved to ``wry_mdc_resp.sv`` in the split
M10   moved to ``wry_mdc_lookup.sv`` in the split
M14   renamed in the split (``s1_valid``, ``s1_op``, ``MDC_OP_REPLAY``)
M11   whitespace of the line changed by Verible
M20   whitespace of the line changed by Verible
M03   left the table, because its line (``if (count_q != '0) begin`` in
      ``wry_pfq_lbuf.sv``) is gone since the issue stage handles four lines
      per cycle
M31   drawn to replace M03 with ``mutant_draw.py --count 1 --kind control``
      across all eleven units, so that 15 rows stay in control logic
===== ======================================================================

In every moved or renamed row the operator and the fault are those of the
first draw, and only the file, line and texts follow the RTL. Line numbers
of the other rows were brought up to date.

6. Results
==========

The table below gives the status of every row. The column "This run" is the
status measured by ``scripts/mutants.sh`` on the tree of this change, with
the rows run one or two at a time (``MUTANT_ONLY``) on a machine shared with
other builds and with ``MUTANT_TIMEOUT=3000`` for all rows but M13. A row
marked "not run" was not reached before the change was committed, and its
status in the column "Previous run" comes from the run on an older RTL that
this document reported before.

=== =============================== ======= ============ ==================== ==================
Id  Line                            Kind    Test         This run             Previous run
=== =============================== ======= ============ ==================== ==================
M01 wry_rowupd.sv:518               control unit-rowupd  KILLED               KILLED
M02 wry_mdc_lookup.sv:585           data    unit-mdc     SURVIVED, waived     SURVIVED, waived
M04 wry_mdc_lookup.sv:202           control unit-mdc     KILLED               KILLED
M05 wry_combine_cut.sv:189          control unit-combine KILLED               KILLED
M06 wry_mdmem.sv:479                data    unit-mdmem   KILLED               KILLED
M07 wry_combine.sv:138              control unit-combine KILLED               KILLED
M08 wry_mdc_resp.sv:156             data    unit-mdc     KILLED               KILLED
M09 wry_pfq_mdpf.sv:86              control unit-pfq     not run              KILLED
M10 wry_mdc_lookup.sv:571           control unit-mdc     EQUIVALENT, eqy      SURVIVED
M11 wry_combine_merge.sv:129        data    unit-combine not run              SURVIVED, waived
M12 wry_mdmem.sv:527                data    unit-mdmem   KILLED               KILLED
M13 wry_rank.sv:101                 data    unit-rank    TIMEOUT              SURVIVED
M14 wry_mdc.sv:385                  control unit-mdc     KILLED               KILLED
M15 wry_pfq_mdpf.sv:103             data    unit-pfq     not run              KILLED
M16 wry_mdc_miss.sv:174             control unit-mdc     KILLED               KILLED
M17 wry_rank.sv:118                 control unit-rank    not run              KILLED
M18 wry_mdmem.sv:536                data    unit-mdmem   not run              KILLED
M19 wry_pfq.sv:458                  control unit-pfq     not run              KILLED
M20 wry_mdc_miss.sv:128             data    unit-mdc     KILLED               KILLED
M21 wry_pfq_mdpf.sv:110             data    unit-pfq     not run              KILLED
M22 wry_mdc_wb.sv:118               data    unit-mdc     SURVIVED             SURVIVED
M23 wry_rank_matrix.sv:22           data    unit-rank    EQUIVALENT, eqy      SURVIVED
M24 wry_mdmem.sv:585                control unit-mdmem   not run              KILLED
M25 wry_thr.sv:303                  control unit-thr     KILLED               KILLED
M26 wry_mdc_miss.sv:204             control unit-mdc     not run              KILLED
M27 wry_pfq_mdpf.sv:119             control unit-pfq     not run              KILLED
M28 wry_pctab.sv:303                data    unit-pctab   proof not finished   SURVIVED
M29 wry_mdmem.sv:247                data    unit-mdmem   not run              KILLED
M30 wry_pfq_mdpf.sv:165             data    unit-pfq     not run              KILLED
M31 wry_rank.sv:234                 control unit-rank    KILLED               -
=== =============================== ======= ============ ==================== ==================

The run therefore does not yet end with every row passed. M13 ran past the
1,200-second limit in its unit test under the machine's load (it survived
the same test in an earlier run of this change), and the eqy proofs of M13
and M22 did not finish within ``MUTANT_PROOF_TIMEOUT``, because eqy splits the
wide sums of ``wry_rank`` and the 512-bit buffer data of ``wry_mdc_wb`` into
thousands of partitions. M28 survived its unit test, and its eqy proof was
still splitting ``wry_pctab`` when this change was committed. Until these
proofs finish, M13, M22 and M28 count as failures of ``make mutants``.
