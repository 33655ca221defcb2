Lane repair and training sequencer design review
================================================

Each row below is a case that failed on an earlier form of the sequencer's
architecture, with the change that fixed it and the test that covers it. Test
names are tests of the sequencer's testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix or reason
     - covered by
   * - LR-1
     - A device hard-repaired earlier (byte group 0, code 4) boots with DQ3
       fused out. The flow starts with remap codes 0, so from DQ3 on every lane
       sees its neighbour's code, the group is classed unrepairable and the
       channel is lost at every boot. A later hard repair is refused.
     - channel lost
     - Each channel starts with ``HARD_READ``, which reads the hard-repair
       register and drives its codes to the PHY as the codes in force. Such a
       group has no spare left. Soft repair changes only groups without a hard
       code, and hard repair takes only groups with a new non-zero code.
     - ``lane_lr1_hard_repair_at_boot``: full flow on a device that holds hard
       repairs at power-up, then a second hard repair on another group
   * - LR-2
     - WRSTN is one pin for the stack. A WRSTN pulse at the start of channel 1
       clears the soft repair of channel 0 in the device while its PHY stays
       remapped, so one byte returns several wrong bits on every beat and no
       error is reported.
     - silent data corruption
     - The flow never pulses WRSTN. It is low only during ``rst_n``, which
       also clears the PHY remap codes. The ``WRAPPER_RESET`` command pulses it
       and rescans the soft codes in force into every channel. The
       specification states what WRSTN does to both repair registers, and the
       device model follows it.
     - ``lane_lr2_two_channel_repair``, ``lane_lr2_wrapper_reset_between_flows``,
       ``lane_lr2_reset_with_repairs``
   * - LR-3
     - Abort or a check watchdog in a write sweep at tap 12 releases a trained,
       working channel with every write lane still at tap 12. Lanes whose eye
       misses tap 12 corrupt writes, and an abort reports no error.
     - data corruption
     - The taps in force are kept in the lane results RAM. An abort or watchdog
       in a sweep writes them back per lane and loads bypass before
       ``training_active`` falls.
     - ``lane_lr3_abort_read_sweep``, ``lane_lr3_abort_write_sweep``,
       ``lane_lr3_check_watchdog_read``, ``lane_lr3_check_watchdog_write``
   * - LR-4
     - Abort or a new command during the hard-repair program wait lands a WIR
       load or reset inside the fuse program time, so the fuses are left partly
       programmed with no read-back.
     - permanent device damage
     - Once the codes are scanned the block stays busy until the read-back
       ends. An abort waits for it and other commands are refused. The
       specification states that a reset in the program time leaves the groups
       unknown.
     - ``lane_lr4_abort_in_program_wait``, ``lane_lr4_raw_scan_in_program_wait``
   * - LR-5
     - A 64-tap write sweep at the fastest WRCK holds its channel for over
       300 us, about 79 refresh intervals, far past the eight postponed
       refreshes the device allows. The controller must either refresh into the
       PHY's bursts or break its credit limit.
     - data loss or protocol violation
     - No grant is held across checks. ``training_active`` keeps data traffic
       off the channel, each check is a request and acknowledge to the PHY,
       which runs it between the controller's commands, and the specification
       gives the longest check from ``CHECK_COUNT``.
     - ``lane_lr5_sweep_with_refresh``: a PHY model that inserts refreshes
       between checks and delays acknowledges, with the longest check measured
       against the specification
