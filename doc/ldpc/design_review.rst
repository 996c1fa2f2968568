LDPC decoder design review
==========================

The LDPC decoder plan was reviewed before design work by a reviewer who had
only the requirements and the plan. The reviewer worked concrete cases
through it and reported the faults below, each with its failing case. Every
fix is part of the decoder's specification. The last column names the test
that covers the case. The tests are in ``dv/ldpc/top``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - Early stop on, two frames in flight. Frame A's last layer of
       iteration 4 is read, then a layer of the other frame, then A issues
       the columns of iteration 5 that the last layer does not share, before
       the write-backs of iteration 4 have decided that no decision changed.
       Written back, those entries change the decoded word after the stop.
       Dropped, they break the rule that every issued entry is written back
       once.
     - serious
     - With early stop on, a frame issues nothing of its next iteration
       until the write-backs of its current iteration have landed and the
       stop decision is made. The other frame issues meanwhile.
     - ``test_ldpc_review.py`` early_stop_each_iteration (stops at every
       iteration from 1 to the limit of 8 and no stop, always with a second
       frame in flight, every write-back and every decoded bit against the
       model)
   * - L2
     - A frame that stops (early stop or abort) frees its slot at its last
       issue. The next frame takes the slot and clears its first-read bits,
       then the old frame's last write-backs land, set those bits and
       overwrite the APP memory, so the new frame's first iteration reads
       the old frame's values. On abort, an issue stopped in mid-layer
       leaves a minimum that never completes, and the write path hangs.
     - serious
     - A frame is finished at its last write-back. Each slot counts its
       entries in flight and is released only at zero. An abort flushes the
       whole pipeline before any slot is given out again.
     - ``test_ldpc_review.py`` abort_in_layer (aborts one cycle apart over
       more than a layer and the pipeline depth, with one and with two
       frames in flight, each followed by a one-beat job) and
       early_stop_then_short_job (stops at iterations 1 to 4, a one-beat job
       behind, with and without a long frame in the other slot)
   * - L3
     - A commit accepted broken codes: an open last layer (its last entry
       without the layer-end flag) whose column completes the column-use
       map, and a descriptor rewritten to a smaller Z or nb after its
       entries passed the checks against the old values.
     - serious
     - A descriptor write checks its own fields and restarts the entry list,
       layer count and column-use map. A commit requires the last entry to
       close its layer.
     - ``test_ldpc_review.py`` descriptor_rewrite and commit_open_layer,
       ``test_ldpc_code.py`` code_rules (each rule broken alone, CODE_STATE
       after every write, jobs on the slots rejected with CONFIG_ERROR)
   * - L4
     - The write phase needs the sign of the old APP value and the entry's
       column, shift and slot, but the message memory's read port then
       serves the other frame, and the Q FIFO held only Q.
     - minor
     - The Q FIFO word carries the sign of the value read and the entry's
       tag beside Q.
     - The write-back comparison of every top-level test
   * - L5
     - K = kb Z can be any integer (Z = 5 and kb = 3 give 15), which TKEEP
       cannot mark to the bit.
     - minor
     - TKEEP marks every byte that holds one of the K bits, and the pad bits
       are zero.
     - ``test_ldpc_review.py`` odd_k (K of 1, 15, 40, 63, 65, 128 and 665,
       every bit of the last beat checked)
