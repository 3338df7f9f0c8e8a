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
that fits the line. Later draws only add rows. A row leaves the table only
when its line is gone or the mutant does not build.

2. Operation
============

``make mutants`` runs ``scripts/mutants.sh`` with ``build/mutants`` as its
folder. For every row the script copies the tracked and untracked files of
the tree into a folder of its own, replaces the old text on the line nearest
the recorded line number, lints the copy with ``make lint-one`` and then runs
the row's test in it. The script accepts the variables below.

================== ======= ==============================================
Variable           Default Meaning
================== ======= ==============================================
``MUTANT_JOBS``    4       copies built and tested at the same time
``MUTANT_TIMEOUT`` 1200    wall-clock limit of one test, in seconds
================== ======= ==============================================

Each row ends with one of the statuses below. The target passes only when
every row is killed or waived.

==================== ======================================================
Status               Meaning
==================== ======================================================
``KILLED``           the test failed on the copy
``SURVIVED``         the test passed on the copy
``SURVIVED, waived`` the test passed, and ``dv/mutants/waived.tsv`` holds a
                     reason for the row
``GONE``             the old text is no longer in the file
``NOBUILD``          the copy did not pass lint
``TIMEOUT``          the test ran past ``MUTANT_TIMEOUT``
==================== ======================================================

3. Survivors
============

A survivor either gets a new test case in its unit testbench or is shown to
leave every port of its unit unchanged. At most two survivors are waived,
each with a reason in ``dv/mutants/waived.tsv`` (``id``, tab, reason). The
table below gives the survivors of the first run and how each was handled.

===== ============================ ==========================================
Id    Change                       Handling
===== ============================ ==========================================
M02   ``s1_evicted_q`` is set      waived, because the fill then takes the
      after a walker eviction      lowest invalid way it may use, which is
      instead of a fill eviction   the evicted way except after an
                                   invalidate walk of an unfenced partition
                                   clears a way with a training in flight.
                                   Both are legal victims and the row data
                                   is the same.
M10   ``tw_valid_q`` is set by     equivalent, not proved by a tool.
      reset                        ``tw_valid_q`` is read only by the tag
                                   forward, which also needs ``s1_first_q``.
                                   Both are reset together and load on every
                                   edge, so they differ only before the
                                   first edge, while ``s1_first_q`` is low.
M11   an unused row candidate      waived, because neither the cut nor
      carries position 15          ``wry_rank`` reads the fields of an
      instead of 0                 invalid candidate, and they have no
                                   specified value.
M13   the context maximum takes    equivalent, because the maximum is the
      ``>=``                       same. The Yosys proof of ``wry_rank``
                                   did not finish within five minutes.
M22   the issue search starts two  equivalent. The extra iterations read
      entries past the last        ``state_q`` past its last entry, which is
                                   never pending. Proved with Yosys
                                   (``equiv_make``, ``equiv_simple -seq 2``,
                                   ``equiv_induct``) on ``wry_mdc_wb``.
M23   the key loop runs one        equivalent. The extra key lies past the
      candidate past the last      end of the array and its write is
                                   discarded. Proved with eqy (sby
                                   strategy, depth 4) on
                                   ``wry_rank_matrix``.
M28   the reset loop runs one      equivalent, not proved by a tool. The
      entry past the last          extra reset writes lie past the end of
                                   the PC table arrays and are discarded.
===== ============================ ==========================================

No test case was added, because every survivor either leaves the unit's
ports unchanged or changes only a value that the specification leaves free.
The proofs of M22 and M23 were run by hand on a copy of the tree and are not
part of ``make mutants``, which still reports their rows as survivors.

4. Results
==========

The table below gives the status of every row as measured by
``scripts/mutants.sh`` with ``MUTANT_JOBS=2``.

=== =========================== ======= ============ ================
Id  Line                        Kind    Test         Status
=== =========================== ======= ============ ================
M01 rtl/wry_rowupd.sv:464       control unit-rowupd  KILLED
M02 rtl/wry_mdc.sv:672          data    unit-mdc     SURVIVED, waived
M03 rtl/wry_pfq_lbuf.sv:128     control unit-pfq     KILLED
M04 rtl/wry_mdc.sv:368          control unit-mdc     KILLED
M05 rtl/wry_combine_cut.sv:139  control unit-combine KILLED
M06 rtl/wry_mdmem.sv:462        data    unit-mdmem   KILLED
M07 rtl/wry_combine.sv:134      control unit-combine KILLED
M08 rtl/wry_mdc.sv:798          data    unit-mdc     KILLED
M09 rtl/wry_pfq_mdpf.sv:86      control unit-pfq     KILLED
M10 rtl/wry_mdc.sv:658          control unit-mdc     SURVIVED
M11 rtl/wry_combine_merge.sv:97 data    unit-combine SURVIVED, waived
M12 rtl/wry_mdmem.sv:505        data    unit-mdmem   KILLED
M13 rtl/wry_rank.sv:93          data    unit-rank    SURVIVED
M14 rtl/wry_mdc.sv:927          control unit-mdc     KILLED
M15 rtl/wry_pfq_mdpf.sv:103     data    unit-pfq     KILLED
M16 rtl/wry_mdc_miss.sv:162     control unit-mdc     KILLED
M17 rtl/wry_rank.sv:110         control unit-rank    KILLED
M18 rtl/wry_mdmem.sv:514        data    unit-mdmem   KILLED
M19 rtl/wry_pfq.sv:425          control unit-pfq     KILLED
M20 rtl/wry_mdc_miss.sv:112     data    unit-mdc     KILLED
M21 rtl/wry_pfq_mdpf.sv:110     data    unit-pfq     KILLED
M22 rtl/wry_mdc_wb.sv:111       data    unit-mdc     SURVIVED
M23 rtl/wry_rank_matrix.sv:23   data    unit-rank    SURVIVED
M24 rtl/wry_mdmem.sv:563        control unit-mdmem   KILLED
M25 rtl/wry_thr.sv:300          control unit-thr     KILLED
M26 rtl/wry_mdc_miss.sv:192     control unit-mdc     KILLED
M27 rtl/wry_pfq_mdpf.sv:119     control unit-pfq     KILLED
M28 rtl/wry_pctab.sv:407        data    unit-pctab   SURVIVED
M29 rtl/wry_mdmem.sv:237        data    unit-mdmem   KILLED
M30 rtl/wry_pfq_mdpf.sv:165     data    unit-pfq     KILLED
=== =========================== ======= ============ ================

The run ended with 25 rows passed and 5 failed. The failed rows are the
survivors M10, M13, M22, M23 and M28 of section 3.
