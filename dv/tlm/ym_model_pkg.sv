// yurt-met transaction-level model

package ym_model_pkg;

  import ym_pkg::*;
  import ym_model_iso_pkg::*;

  `include "dv/tlm/ym_model_types.svh"
  `include "dv/tlm/ym_model_math.svh"
  `include "dv/tlm/ym_model_jets.svh"
  `include "dv/tlm/ym_model_bank.svh"
  `include "dv/tlm/ym_model_record.svh"

  class ym_model;
    // Configuration
    ym_cfg_t              cfg;
    bit                   enable;
    bit            [ 8:0] latency;
    bit            [ 5:0] link_enable;
    bit            [17:0] link_id;
    bit            [ 2:0] chain_pos;
    bit            [ 7:0] relock;
    bit            [ 7:0] timeout;
    bit            [ 5:0] sat_policy;
    bit            [ 5:0] cascade_window;
    bit            [ 9:0] default_z0;
    bit            [ 7:0] irq_mask;
    ym_bank               bank                 [       2];
    bit                   active_bank;
    bit                   switch_pending;
    bit                   switch_taken;
    longint               switch_slot;
    longint               switch_readout;
    bit            [15:0] commit_event;
    longint               commit_cycle;
    bit                   commit_while_busy;

    // Timer
    longint               cycle;
    bit            [ 2:0] reset_history;
    bit                   in_reset;
    bit                   running;
    int                   phase;
    longint               slot;
    bit                   slot_active[longint];
    longint               slot_start[longint];
    longint               first_start;
    int                   outstanding;
    bit                   busy_previous;
    bit                   busy_status;
    longint               sync_error_cycles    [       $];
    int                   sync_errors;

    // Receivers
    ym_frame              current              [NumLinks];
    longint               last_word            [NumLinks];
    ym_frame              slot_frame[longint];
    int                   pending_received     [NumLinks];
    int                   garbage              [NumLinks];
    int                   silent_run           [NumLinks];
    bit                   resume_armed         [NumLinks];

    // Aligner
    bit                   locked;
    longint               lock_cycle;
    bit            [15:0] expected;
    int                   relock_run;
    longint               expected_slot;

    // Cascade
    ym_event              events               [       $];
    bit                   held_valid;
    ym_casc_bits_t        held_value;
    int                   cascade_discards;
    bit                   discard_before_merge;

    // Results
    ym_record             records              [       $];
    ym_topn_record        topn_records         [       $];
    int                   topn_outstanding;
    ym_record             releasing            [       $];
    ym_casc_out_t         cascade_out          [       $];
    int                   events_done;
    int                   late_commits;
    bit                   verbose;

    // APB transfer phases
    bit                   setup_in_reset;
    bit                   setup_pending;
    longint               setup_cycle;
    bit            [31:0] setup_rdata;
    bit            [31:0] setup_state;

    // Cover points hit in the current step, and the previous read-out
    ym_cover_t            cover_now;
    ym_record             last_readout;

    // Watchdog
    ym_record             readouts             [       $];
    ym_upset_t            upsets               [       $];
    bit                   miss_pending;
    longint               miss_cycle;
    longint               clear_cycles         [       $];
    int                   watchdog_count;
    int                   carry                [NumLinks];
    longint               stale_drops          [NumLinks];
    longint               stale_pending        [NumLinks];
    longint               stale_due;
    longint               stale_open           [NumLinks];
    longint               stale_open_pending   [NumLinks];
    longint               extra_cycle;
    ym_stage_e            extra_stage;
    longint               dropped_total        [NumLinks];

    // Interrupt status
    ym_irq_set_t          irq_sets             [       $];
    ym_irq_write_t        irq_writes           [       $];
    int                   base_sync;
    int                   base_discards;
    int                   base_watchdog;
    longint               base_stale           [NumLinks];
    longint               base_stale_open      [NumLinks];

    `include "dv/tlm/ym_model_control.svh"
    `include "dv/tlm/ym_model_watchdog.svh"
    `include "dv/tlm/ym_model_link.svh"
    `include "dv/tlm/ym_model_decode.svh"
    `include "dv/tlm/ym_model_candidates.svh"
    `include "dv/tlm/ym_model_event.svh"
    `include "dv/tlm/ym_model_cascade.svh"
    `include "dv/tlm/ym_model_regs.svh"
    `include "dv/tlm/ym_model_topn.svh"

  endclass

endpackage
