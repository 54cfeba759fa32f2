Alnaslink-CF test plan
======================

The block is checked at two levels. The hardest units have testbenches of
their own in ``dv/<unit>``, which drive the unit alone and compare it with a
model written from the interface specification. The top-level harness
``aln_sim`` runs the whole block against a transaction-level reference model,
the fabric model and the 63 other adapters, and predicts every delivered
packet. Every test runs on a fixed, named seed with assertions on, and
``make test`` runs them all.

On top of the tests, ``make coverage`` measures how much of the RTL the tests
reach and counts the cover points below, ``make mutants-ci`` plants one-line
faults in copies of the RTL that the unit tests must catch, ``make formal``
proves the library units, the reservation pool, the link transmitter and
receiver, the merge's head bound and the release order of a reorder context
at small sizes, and ``make model`` checks the link protocol in Murphi.

Features and their checks
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Feature
     - Unit tests
     - Top-level tests
   * - Segmentation, unaligned packing, cell sequence per context
     - ``seg_basic``
     - every ``sim_*`` run, packet by packet against the model
   * - VOQ table, decisions, commands, send windows, VOQ-state cells,
       sessions at the source
     - ``voq_*``
     - ``sim_both_*``, ``sim_reset*``, ``sim_drop_voq_state``,
       ``sim_irq_tm_error``
   * - Spraying, fencing of links that leave UP or are full, rescue lane
     - ``spray_basic``, ``spray_unsent``
     - ``sim_kill_link``, ``sim_link_kill_*``, ``sim_link_kill_series``
   * - Hold-limit copies on another link in time, never back on the
       copying link
     - ``spray_copy``
     - ``sim_copy_other_link`` (with the held-copy check),
       ``sim_copy_after_nak``, and the placement check of every ``sim_*``
       run
   * - Link transmitter and receiver: CRC, sequence, Ack and Nak, replay,
       REPLAY_NUM, flow control, ring ECC
     - ``link_tb_*``, ``link_*`` (back to back), ``link_retry``
     - ``sim_cell_err``, ``sim_link_*``, ``sim_irq_ecc_ring``,
       ``sim_irq_ecc_ring_corrected``
   * - Link manager: bring-up, retrain, failure, rescue, flap damping,
       error-rate retrain
     - ``link_tb_*``, ``link_*``
     - ``sim_link_*``, ``sim_irq_link_kill``, ``sim_irq_damping``,
       ``sim_irq_retrain``, ``sim_irq_link_disable``
   * - Reset and initialization: no port takes a transfer and no link gets
       past ``LmTrain`` until the sweeps are done, every link UP again after
       a reset in mid-traffic, an access in the first cycle after the reset
     - ``link_tb_reset``
     - ``sim_reset``, ``sim_reset_4src``, ``sim_reset_edge``, and the
       initialization checks of every ``sim_*`` run
   * - Reachability and the double-buffered link table
     - ``reach_table``
     - every ``sim_*`` run (reachability cells from the fabric elements)
   * - Reorder, duplicate and window drops, timeouts, late-tail discard,
       sessions at the destination, egress merge
     - ``rob_reorder``, ``rob_link_hold``, ``rob_drop_burst``,
       ``rob_full_buffer``
     - ``sim_both_95``, ``sim_irq_reorder_timeout``, ``sim_irq_ecc_buffer*``,
       ``sim_irq_control_dropped``
   * - Reassembly, whole-packet drop, the tuser error flag
     - ``reasm_stream``
     - every ``sim_*`` run, ``sim_irq_ecc_buffer``
   * - Credit scheduler: grants, pool, audit, shapers, strict priority and WFQ
     - ``csched_*``, ``csched_wfq_*``
     - ``sim_wfq_share``, ``sim_wfq_class``, ``sim_pool_9216``,
       ``sim_drop_credit``, ``sim_pool_claim``, ``sim_pool_claim_small``,
       ``sim_pool_claim_large``
   * - Registers, counters, error capture and interrupts
     - ``csr_regs``, ``csr_regs_reduced``, ``csr_select_again``,
       ``csr_select_again_reduced``
     - ``sim_irq_*``, ``sim_link_words``, and the counter check at the end
       of every ``sim_*`` run
   * - Library: FIFO, arbiter, SECDED, CRC-32, CRC-16, RAM, reset synchronizer
     - ``lib_*``
     - through every unit above, except ``aln_ffs_rot`` and
       ``aln_rst_sync``, which no unit uses and only ``lib_ffs`` and
       ``lib_rst_sync`` run

Coverage
--------

``make coverage`` runs ``make test`` with ``COVERAGE=1``. Every test binary is
then built with Verilator's line and user coverage into ``build/coverage``,
and each test writes its counts when it ends. The tests are judged exactly as
in ``make test``, known issues included, so CI runs ``make coverage`` in its
place and builds every testbench once. The counts of all unit and
top-level tests are merged, and the target fails when any of these holds:

* fewer than 90% of the lines or of the branches of the RTL in
  ``rtl/aln_full.f`` are hit,
* a named cover point is hit by no test,
* a test that passed left no coverage data,
* an exclusion no longer matches the RTL.

A line can be left out of the figures only through
``dv/coverage/exclusions.tsv``, which gives the reason for each entry.
Functions that only run at elaboration (to size parameters or fill constant
tables) are such exclusions.

The cover points are ``cover property`` statements in bind modules
(``dv/coverage/aln_cover_*.sv``), bound into the RTL modules that hold the
signals, so no RTL file carries them. A bind module reaches every instance of
its module, in the unit testbenches and at the top level alike. The error
classes are the exception. The register testbench drives the error inputs of
``aln_csr`` directly, so a class counts only when it is raised inside the
whole block (hierarchy ``aln_top``).

Cover points
------------

The column "Hit by" names up to four tests that hit the point in the last
``make coverage`` run. The full list is written to
``build/coverage/summary.txt``.

Error classes
~~~~~~~~~~~~~

One point per class of ``INT_STATUS``, hit when the class fires at
``aln_csr_errors`` (module ``aln_cover_csr_errors``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Hit by
   * - ``error_link_crc``
     - ``sim_cell_err``, ``sim_err_burst_2202``, ``sim_ingress_95``, ``sim_irq_retrain`` and 12 more
   * - ``error_link_framing``
     - ``sim_cell_err``, ``sim_err_burst_2202``, ``sim_ingress_95``, ``sim_irq_damping`` and 15 more
   * - ``error_link_protocol``
     - ``sim_link_err_burst``, ``sim_link_err_burst_2203``, ``sim_link_err_burst_2206``, ``sim_link_flap`` and 6 more
   * - ``error_link_malformed``
     - ``sim_241_95``, ``sim_backpressure``, ``sim_backpressure_4src``, ``sim_both_50`` and 36 more
   * - ``error_ring_ecc_corrected``
     - ``sim_irq_ecc_ring_corrected``
   * - ``error_ring_ecc_uncorrectable``
     - ``sim_irq_ecc_ring``
   * - ``error_link_retrain``
     - ``sim_err_burst_2202``, ``sim_irq_retrain``, ``sim_link_err_burst``, ``sim_link_err_burst_2203`` and 2 more
   * - ``error_link_failed``
     - ``sim_err_burst_2202``, ``sim_ingress_95``, ``sim_irq_damping``, ``sim_irq_link_kill`` and 12 more
   * - ``error_spray_drop``
     - ``sim_241_95``, ``sim_backpressure``, ``sim_backpressure_4src``, ``sim_both_50`` and 36 more
   * - ``error_tm_error``
     - ``sim_irq_tm_error``
   * - ``error_credit_error``
     - ``sim_backpressure``, ``sim_backpressure_4src``, ``sim_err_burst_2202``, ``sim_irq_link_kill`` and 14 more
   * - ``error_context_drop``
     - ``sim_err_burst_2202``, ``sim_irq_damping``, ``sim_kill_link``, ``sim_link_err_burst_2204`` and 6 more
   * - ``error_context_timeout``
     - ``sim_irq_reorder_timeout``
   * - ``error_buffer_ecc_corrected``
     - ``sim_irq_ecc_buffer_corrected``
   * - ``error_buffer_ecc_uncorrectable``
     - ``sim_irq_ecc_buffer``
   * - ``error_reasm_error``
     - ``sim_irq_ecc_buffer``
   * - ``error_control_dropped``
     - ``sim_irq_control_dropped``
   * - ``error_link_damped``
     - ``sim_err_burst_2202``, ``sim_irq_damping``, ``sim_link_err_burst``, ``sim_link_err_burst_2203`` and 4 more

Link state transitions
~~~~~~~~~~~~~~~~~~~~~~

One point per transition that ``aln_lmgr_link`` can take, on its
``state_q`` and ``state_d`` (module ``aln_cover_lmgr_link``). No other
transition exists in the state machine.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Hit by
   * - ``state_down_to_align``
     - ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 75 more
   * - ``state_align_to_handshake``
     - ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 75 more
   * - ``state_align_to_failed``
     - ``sim_irq_link_disable``
   * - ``state_handshake_to_up``
     - ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 75 more
   * - ``state_handshake_to_failed``
     - ``link_rejoin``, ``link_rejoin_ack``, ``link_tb_damping``, ``sim_link_err_burst`` and 2 more
   * - ``state_up_to_retrain``
     - ``link_error_rate``, ``link_retrain``, ``link_tb_b2b_rand_1e2``, ``link_tb_ep_rand_1e2`` and 15 more
   * - ``state_up_to_failed``
     - ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_hold`` and 27 more
   * - ``state_retrain_to_up``
     - ``link_error_rate``, ``link_retrain``, ``link_tb_b2b_rand_1e2``, ``link_tb_ep_rand_1e2`` and 11 more
   * - ``state_retrain_to_failed``
     - ``link_tb_model_stale_ack``, ``link_tb_retrain_join``, ``sim_err_burst_2202``, ``sim_link_err_burst_2204`` and 1 more
   * - ``state_failed_to_down``
     - ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_hold`` and 31 more

Cell lengths and control words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At each receiver's framing (``aln_lrx_frame``, module
``aln_cover_lrx_frame``), ``cell_words_4`` to ``cell_words_16`` count cells
of that length that end with a good CRC-32. The control word points count
words taken at a unit boundary with a good CRC-16, one per kind: idle,
alignment, Ack, Nak by a bad cell (``overrun`` 0) and by an overrun
(``overrun`` 1), flow control XON and XOFF, and the link-management steps
``LmTrain``, ``LmTrainAck`` and ``LmConfirm``. ``LmStatus`` is reserved and
never sent, so it has no point.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Hit by
   * - ``cell_words_4`` to ``cell_words_16``
     - each length by 64 or more tests
   * - ``control_idle``, ``control_align``
     - ``control_idle``: ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 74 more; ``control_align``: ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 75 more
   * - ``control_ack``
     - ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 74 more
   * - ``control_nak_error``
     - ``link_error_rate``, ``link_retrain``, ``link_smoke``, ``link_tb_b2b_rand_1e2`` and 29 more
   * - ``control_nak_overrun``
     - ``link_hold``, ``link_smoke``, ``link_tb_b2b_rand_1e2``, ``link_tb_b2b_rand_1e4`` and 3 more
   * - ``control_flow_xon``, ``control_flow_xoff``
     - ``control_flow_xon``: ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 75 more; ``control_flow_xoff``: ``link_hold``, ``link_smoke``, ``link_tb_b2b_rand_1e2``, ``link_tb_b2b_rand_1e4`` and 5 more
   * - ``control_lm_train``, ``control_lm_train_ack``, ``control_lm_confirm``
     - ``control_lm_train``: ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 75 more; ``control_lm_train_ack``: ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 38 more; ``control_lm_confirm``: ``link_damp``, ``link_damp_enable``, ``link_damp_step``, ``link_error_rate`` and 75 more

Corner cases
~~~~~~~~~~~~

Each corner case of the specification is covered where the specification
places it.

.. list-table::
   :header-rows: 1
   :widths: 26 22 30 22

   * - Case
     - Cover point
     - Condition
     - Hit by
   * - Sequence wraps from 4095 to 0, with a duplicate just inside the 2,048
       window
     - ``corner_wrap_duplicate`` (``aln_lrx_seq``)
     - NEXT_RCV_SEQ has passed 4095 since the last fresh bring-up, and a good
       cell 2,048 behind it is judged a duplicate while NEXT_RCV_SEQ is below
       2,048
     - ``link_tb_wrap``, ``link_wrap``
   * - Nak during a replay
     - ``corner_nak_during_replay`` (``aln_ltx_retry``)
     - A Nak in range starts a replay while the send pointer is still behind
       the new-cell pointer
     - ``link_retry``, ``link_tb_b2b_rand_1e2``, ``link_tb_error_rate``, ``link_tb_nak_replay`` and 4 more
   * - REPLAY_NUM rollover in the middle of a cell
     - ``corner_rollover_mid_cell`` (``aln_ltx``)
     - The rollover is decided while the transmitter is past the first word
       of a cell
     - ``link_retrain``, ``link_tb_nak_replay``, ``link_tb_retrain_join``, ``link_tb_rollover``
   * - Reorder timeout in the same cycle as the late cell
     - ``corner_timeout_late_cell`` (``aln_rob_timeout``)
     - A cell of the context is accepted in the cycle its timeout is decided
       at the sweep, or while its timeout probe is in flight, and the timeout
       is dropped
     - ``rob_drop_burst``, ``rob_reorder``, ``sim_irq_reorder_timeout``
   * - Link leaves the spray while cells are queued for it
     - ``corner_link_left_queued`` (``aln_spray``)
     - A link leaves UP while its transmitter holds unsent bytes
     - ``sim_link_err_burst``, ``sim_link_err_burst_2203``, ``sim_link_err_burst_2204``, ``sim_link_err_burst_2206`` and 3 more

Points next to the corner cases check the cases around them:
``sequence_wrap`` and ``window_edge_gap`` (the first sequence past the
duplicate window is a gap) in ``aln_lrx_seq``, ``timer_meets_ack`` (an Ack
that makes progress in the cycle REPLAY_TIMER expires) and
``sent_range_wrap`` (an Ack frees cells while the sent range runs across
4095) in ``aln_ltx_retry``, ``rollover_between_cells`` in ``aln_ltx``, and
``cell_turned_back`` (a write that met its link leaving UP) in
``aln_spray``.
