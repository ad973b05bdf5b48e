// ============================================================================
// nsn_seq.sv : pattern sequencer
// ============================================================================

module nsn_seq
  import nsn_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Only the pattern and timing fields of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // from nsn_kon
    input  logic                   i_clear,         // pulse, run accepted
    input  logic                   i_start,         // pulse
    input  logic                   i_abort,         // pulse or level
    input  div_e                   i_div,           // effective divide (soft start)
    input  logic                   i_if_mode,       // level, in-field session
    input  logic [    SLICE_W-1:0] i_slice_len,     // checkpoint intervals per slice, 0 as 1
    input  div_e                   i_save_div,      // save and restore divide, code 3 as DIV_2
    input  logic                   i_resume,        // pulse, next slice from suspension
    input  logic                   i_cut,           // level, restore after the current capture
    output logic                   o_save_started,  // level, first save pulse issued
    output logic                   o_save_shift,    // level, save or restore shift
    output logic                   o_sample_save,   // with o_sample, to the save buffer
    output logic                   o_restore_start, // pulse, restore word 0 is read
    output logic                   o_restore_load,  // pulse, restore register takes a word
    output logic                   o_restore_sel,   // level, chain inputs from restore
    output logic                   o_slice_done,    // pulse, restore and compares done
    output logic                   o_suspended,     // level, between slices
    output logic                   o_shift_edge,    // pulse per shift edge
    output logic                   o_done,          // pulse, run finished or aborted
    output logic                   o_aborted,       // with o_done
    output logic [      PAT_W-1:0] o_pat_done,      // patterns completed
    // to nsn_prpg and nsn_psh
    output logic                   o_adv,
    output logic                   o_init_adv,
    output logic                   o_reseed,
    output logic                   o_comp_clear,
    input  logic                   i_shadow_valid,
    input  logic [      PAT_W-1:0] i_shadow_pat,
    // to nsn_cmp
    output logic                   o_sample,
    output logic                   o_sample_valid,
    output logic                   o_sample_ckpt,
    output logic                   o_sample_final,
    output logic                   o_mask_swap,
    output logic [      PAT_W-1:0] o_unload_pat,
    input  logic                   i_mask_pending,  // a mask record is held
    input  logic [    CNT16_W-1:0] i_mask_taken,    // mask records taken this run
    output logic                   o_mask_code_lo,  // mask-code low byte on this step
    output logic                   o_mask_code_hi,  // mask-code high byte on this step
    // from nsn_misr
    output logic                   o_misr_clear,
    input  logic                   i_ckpt_done,
    input  logic                   i_ckpt_fail,
    input  logic                   i_final_done,
    // to nsn_occ, per domain
    output logic [NUM_DOMAINS-1:0] o_shift_en,      // shift pulse in the next cycle
    output logic                   o_cap_start,     // window begins
    output logic                   o_cap_pulse,     // with o_cap_start: 0 settle only
    output logic                   o_cap_abort,     // level, no further pulses start
    input  logic [NUM_DOMAINS-1:0] i_cap_done,      // scan enable rises two edges later
    output logic                   o_scan_en_hold,  // compression: scan enable kept low
    // to nsn_tpx
    output logic                   o_pat_load,      // load advance of a pattern
    output logic [      PAT_W-1:0] o_pat_idx,
    output logic                   o_tester_strobe
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  localparam int unsigned POS_W = 3;
  localparam int unsigned INIT_W = 4;
  localparam int unsigned PEND_W = 2;

  typedef enum logic [3:0] {
    ST_IDLE    = 4'd0,
    ST_SEED    = 4'd1,
    ST_WIN     = 4'd2,
    ST_PREP    = 4'd3,
    ST_LOAD    = 4'd4,
    ST_SHIFT   = 4'd5,
    ST_FINAL   = 4'd6,
    ST_STOP    = 4'd7,
    ST_RESTORE = 4'd8,
    ST_SUSPEND = 4'd9
  } state_e;

  // Last position of a shift period, N - 1
  function automatic logic [POS_W-1:0] period_last(input div_e sel);
    unique case (sel)
      DIV_4:   period_last = POS_W'(3);
      DIV_8:   period_last = POS_W'(7);
      default: period_last = POS_W'(1);
    endcase
  endfunction

  // ==========================================================================
  // Derived settings
  // ==========================================================================
  logic [ LEN_W-1:0] edge_last;
  logic [ INIT_W-1:0] init_total;
  logic               comp;
  logic [SLICE_W-1:0] slice_last;

  // With the mask code, one init advance is taken as two so that the
  // code word is never the only word in the ring at the load advance.
  always_comb begin
    edge_last  = i_cfg.shift_len - LEN_W'(1);
    comp       = i_cfg.comp_mode;
    slice_last = (i_slice_len == '0) ? '0 : i_slice_len - SLICE_W'(1);
    init_total = INIT_W'(i_cfg.comp_init_adv);
    if (i_cfg.comp_init_adv == '0) begin
      init_total = INIT_W'(8);
    end else if (i_cfg.comp_mask_en && (i_cfg.comp_init_adv == INIT_W'(1))) begin
      init_total = INIT_W'(2);
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  state_e                   state_r;
  state_e                   state_nxt;
  logic   [      PAT_W-1:0] phase_r;
  logic   [      PAT_W-1:0] phase_nxt;
  logic   [      LEN_W-1:0] edge_r;
  logic   [      LEN_W-1:0] edge_nxt;
  logic   [      POS_W-1:0] pos_r;
  logic   [      POS_W-1:0] pos_nxt;
  logic   [      POS_W-1:0] pos_last_r;
  logic   [      POS_W-1:0] pos_last_nxt;
  logic   [    CNT16_W-1:0] ckpt_phase_r;
  logic   [    CNT16_W-1:0] ckpt_phase_nxt;
  logic   [     PEND_W-1:0] ckpt_pend_r;
  logic   [     PEND_W-1:0] ckpt_pend_nxt;
  logic   [    CNT16_W-1:0] reseed_used_r;
  logic   [    CNT16_W-1:0] reseed_used_nxt;
  logic   [     INIT_W-1:0] init_left_r;
  logic   [     INIT_W-1:0] init_left_nxt;
  logic   [NUM_DOMAINS-1:0] cap_seen_r;
  logic   [NUM_DOMAINS-1:0] cap_seen_nxt;
  logic                     cap_win_r;
  logic                     cap_win_nxt;
  logic                     abort_r;
  logic                     abort_nxt;
  logic                     final_seen_r;
  logic                     final_seen_nxt;
  logic                     se_hold_r;
  logic                     se_hold_nxt;

  // In-field slice
  logic                     save_r;
  logic                     save_nxt;
  logic                     resume_r;
  logic                     resume_nxt;
  logic                     restore_r;
  logic                     restore_nxt;
  logic                     restore_due_r;
  logic                     restore_due_nxt;
  logic                     restore_armed_r;
  logic                     restore_armed_nxt;
  logic                     win_age_r;
  logic                     cut_r;
  logic                     cut_nxt;
  logic   [    SLICE_W-1:0] slice_ckpt_r;
  logic   [    SLICE_W-1:0] slice_ckpt_nxt;

  // Registered outputs
  logic                     adv_r;
  logic                     adv_nxt;
  logic                     init_adv_r;
  logic                     init_adv_nxt;
  logic                     reseed_r;
  logic                     reseed_nxt;
  logic                     comp_clear_r;
  logic                     comp_clear_nxt;
  logic                     sample_r;
  logic                     sample_nxt;
  logic                     sample_valid_r;
  logic                     sample_valid_nxt;
  logic                     sample_ckpt_r;
  logic                     sample_ckpt_nxt;
  logic                     sample_final_r;
  logic                     sample_final_nxt;
  logic                     mask_swap_r;
  logic                     mask_swap_nxt;
  logic   [      PAT_W-1:0] unload_pat_r;
  logic   [      PAT_W-1:0] unload_pat_nxt;
  logic                     code_lo_r;
  logic                     code_lo_nxt;
  logic                     code_hi_r;
  logic                     code_hi_nxt;
  logic                     misr_clear_r;
  logic                     misr_clear_nxt;
  logic                     shift_en_r;
  logic                     shift_en_nxt;
  logic                     shift_edge_r;
  logic                     cap_start_r;
  logic                     cap_start_nxt;
  logic                     cap_pulse_r;
  logic                     cap_pulse_nxt;
  logic                     pat_load_r;
  logic                     pat_load_nxt;
  logic   [      PAT_W-1:0] pat_idx_r;
  logic   [      PAT_W-1:0] pat_idx_nxt;
  logic                     strobe_r;
  logic                     strobe_nxt;
  logic                     done_r;
  logic                     done_nxt;
  logic                     aborted_r;
  logic                     aborted_nxt;
  logic   [      PAT_W-1:0] pat_done_r;
  logic   [      PAT_W-1:0] pat_done_nxt;
  logic                     save_started_r;
  logic                     save_shift_r;
  logic                     save_shift_nxt;
  logic                     sample_save_r;
  logic                     sample_save_nxt;
  logic                     restore_start_r;
  logic                     restore_start_nxt;
  logic                     restore_load_r;
  logic                     restore_load_nxt;
  logic                     restore_sel_r;
  logic                     restore_sel_nxt;
  logic                     slice_done_r;
  logic                     slice_done_nxt;
  logic                     suspended_r;

  // ==========================================================================
  // Conditions
  // ==========================================================================
  logic                     shift_go;
  logic                     pos_wrap;
  logic                     ckpt_phase;
  logic                     last_phase;
  logic                     last_stim;
  logic                     cap_ready;
  logic                     seed_ok;
  logic                     reseed_hit;
  logic                     grid_ok;
  logic                     early_stop;
  logic                     mask_ok;
  logic                     load_ok;
  logic                     stop_now;
  logic                     abort_in;
  logic                     restore_ok;
  div_e                     shift_div;

  // No shift pulse and no capture pulse start once an abort is seen. From
  // the first save pulse of a slice on the abort is ignored, because the
  // save must complete and the restore must run; an abort that the key-on
  // manager raised in the cycle of that pulse is therefore not taken.
  assign abort_in = i_abort & ~(i_if_mode & save_started_r);
  assign stop_now = abort_in | abort_r;
  assign shift_go = shift_en_r & ~stop_now;

  // Save and restore shifts run at the save divide
  assign shift_div = (save_r || restore_r) ? i_save_div : i_div;

  always_comb begin
    pos_wrap   = (pos_r == pos_last_r);
    ckpt_phase = (i_cfg.ckpt_interval != '0) && (ckpt_phase_r == '0) && (phase_r != '0);
    last_phase = (phase_r == i_cfg.pat_count);
    // Last stimulus advance of a shift phase that a window follows
    last_stim  = comp && i_cfg.comp_mask_en && !last_phase;
    cap_ready  = &(cap_seen_r | i_cap_done);

    // Reseed records apply from pattern 1 on, in LBIST mode only
    reseed_hit = !comp && (phase_r != '0) && i_shadow_valid && (i_shadow_pat == phase_r);
    seed_ok    = comp || (phase_r == '0) || i_shadow_valid
                 || (reseed_used_r == i_cfg.reseed_count);

    // Compression: load advance on the advance slot after the init advances
    grid_ok    = !comp || (pos_wrap && (init_left_r == '0));

    // An unload waits for its mask record. The next record must sit in the
    // holding register of nsn_cmp, unless every record has been taken, because
    // the swap before the load advance can only apply a record already held.
    mask_ok    = i_mask_pending || (i_mask_taken >= i_cfg.mask_count);

    // A slice always runs to its restore, so no early stop in-field
    early_stop = i_cfg.early_stop && i_ckpt_fail && (ckpt_pend_r == '0) && !i_if_mode;

    // In-field: the shift after this window is a restore once the flag has
    // settled, and then only after its read request went out
    restore_ok = !i_if_mode || save_r || (win_age_r && (!restore_due_r || restore_armed_r));

    load_ok    = cap_ready && (ckpt_pend_r == '0) && (seed_ok || resume_r) && grid_ok
                 && (mask_ok || !cap_win_r) && restore_ok;
  end

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    state_nxt        = state_r;
    phase_nxt        = phase_r;
    edge_nxt         = edge_r;
    pos_nxt          = pos_wrap ? '0 : pos_r + POS_W'(1);
    pos_last_nxt     = pos_wrap ? period_last(shift_div) : pos_last_r;
    ckpt_phase_nxt   = ckpt_phase_r;
    ckpt_pend_nxt    = ckpt_pend_r - PEND_W'(i_ckpt_done);
    reseed_used_nxt  = reseed_used_r;
    init_left_nxt    = init_left_r;
    cap_seen_nxt     = cap_seen_r | i_cap_done;
    cap_win_nxt      = cap_win_r;
    abort_nxt        = abort_r | abort_in;
    final_seen_nxt   = final_seen_r | i_final_done;
    se_hold_nxt      = se_hold_r;

    save_nxt          = save_r;
    resume_nxt        = resume_r;
    restore_nxt       = restore_r;
    restore_armed_nxt = 1'b0;
    cut_nxt           = cut_r | (i_cut & i_if_mode);
    slice_ckpt_nxt    = slice_ckpt_r;
    save_shift_nxt    = save_shift_r;
    sample_save_nxt   = 1'b0;
    restore_start_nxt = 1'b0;
    restore_load_nxt  = 1'b0;
    restore_sel_nxt   = restore_sel_r;
    slice_done_nxt    = 1'b0;

    // Slice end known from the registers of this window
    restore_due_nxt   = (state_r == ST_WIN) && i_if_mode && !save_r
                        && (last_phase || cut_r || (ckpt_phase && (slice_ckpt_r >= slice_last)));

    adv_nxt          = 1'b0;
    init_adv_nxt     = 1'b0;
    reseed_nxt       = 1'b0;
    comp_clear_nxt   = 1'b0;
    sample_nxt       = 1'b0;
    sample_valid_nxt = 1'b0;
    sample_ckpt_nxt  = 1'b0;
    sample_final_nxt = 1'b0;
    mask_swap_nxt    = 1'b0;
    unload_pat_nxt   = unload_pat_r;
    code_lo_nxt      = 1'b0;
    code_hi_nxt      = 1'b0;
    misr_clear_nxt   = 1'b0;
    shift_en_nxt     = 1'b0;
    cap_start_nxt    = 1'b0;
    cap_pulse_nxt    = 1'b0;
    pat_load_nxt     = 1'b0;
    pat_idx_nxt      = pat_idx_r;
    strobe_nxt       = 1'b0;
    done_nxt         = 1'b0;
    aborted_nxt      = 1'b0;
    pat_done_nxt     = pat_done_r;

    unique case (state_r)
      // ----------------------------------------------------------------------
      ST_IDLE: begin
        abort_nxt = 1'b0;
        if (i_start) begin
          state_nxt       = ST_SEED;
          misr_clear_nxt  = 1'b1;
          phase_nxt       = '0;
          ckpt_phase_nxt  = '0;
          ckpt_pend_nxt   = '0;
          reseed_used_nxt = '0;
          final_seen_nxt  = 1'b0;
          unload_pat_nxt  = '0;
          pat_idx_nxt     = '0;
          pat_done_nxt    = '0;
          // In-field: the first shift of the session is the save
          save_nxt        = i_if_mode;
        end
      end

      // ----------------------------------------------------------------------
      // Initial seed, then the settle-only window raises scan enable
      ST_SEED: begin
        if (abort_r) begin
          state_nxt   = ST_IDLE;
          done_nxt    = 1'b1;
          aborted_nxt = 1'b1;
        end else if (i_shadow_valid && (i_shadow_pat == '0)) begin
          state_nxt     = ST_WIN;
          reseed_nxt    = 1'b1;
          cap_start_nxt = 1'b1;
          cap_win_nxt   = 1'b0;
          cap_seen_nxt  = '0;
          pos_last_nxt  = period_last(i_div);
          // Compression: the seed cycle is cycle 0 of the first window
          if (comp) begin
            init_left_nxt = init_total;
            pos_nxt       = '0;
            strobe_nxt    = 1'b1;
          end else begin
            init_left_nxt = '0;
            pos_nxt       = POS_W'(1);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Capture or settle window, compression preparation alongside
      ST_WIN: begin
        // Init advances in the advance slots, none once an abort is seen.
        // Only the first window of a session issues its clearing one here.
        if (comp && (pos_r == '0) && (init_left_r != '0) && !stop_now) begin
          init_adv_nxt   = 1'b1;
          init_left_nxt  = init_left_r - INIT_W'(1);
          comp_clear_nxt = (init_left_r == init_total);
          code_hi_nxt    = i_cfg.comp_mask_en && (init_left_r == init_total);
        end
        if (comp && pos_wrap && (init_left_r != '0) && !stop_now) begin
          strobe_nxt = 1'b1;
        end

        // Scan enable of the finished capture sequence waits for the load
        if (comp && (|i_cap_done)) begin
          se_hold_nxt = 1'b1;
        end

        if (cap_win_r && cap_ready && !(&cap_seen_r)) begin
          pat_done_nxt = pat_done_r + PAT_W'(1);
        end

        // Restore read request, two cycles or more ahead of the first load
        if (restore_due_r && win_age_r && !restore_armed_r) begin
          restore_start_nxt = 1'b1;
        end
        restore_armed_nxt = restore_armed_r || restore_start_nxt;

        if (cap_ready && (abort_r || early_stop)) begin
          state_nxt = ST_STOP;
        end else if (load_ok) begin
          state_nxt       = ST_PREP;
          reseed_nxt      = reseed_hit && !resume_r;
          reseed_used_nxt = reseed_used_r + CNT16_W'(reseed_hit && !resume_r);
          strobe_nxt      = comp;
          mask_swap_nxt   = cap_win_r;
          unload_pat_nxt  = phase_r - PAT_W'(1);
          restore_nxt     = restore_due_r && i_if_mode && !save_r;
        end
      end

      // ----------------------------------------------------------------------
      // Reseed slot, one cycle ahead of the load advance
      ST_PREP: begin
        if (abort_r) begin
          state_nxt   = ST_IDLE;
          done_nxt    = 1'b1;
          aborted_nxt = 1'b1;
        end else begin
          state_nxt    = ST_LOAD;
          adv_nxt      = !resume_r;
          pat_load_nxt = !resume_r;
          pat_idx_nxt  = phase_r;
          se_hold_nxt  = 1'b0;
          // In-field: the restore takes its first word with the load advance,
          // the save after a resume has its load advance behind it
          restore_load_nxt = restore_r;
          save_shift_nxt   = save_r || restore_r;
          // Compression at N > 2 leaves idle cycles before the first pulse
          shift_en_nxt = !comp || (pos_last_r == POS_W'(1));
          code_lo_nxt  = last_stim && (edge_last == '0);
        end
      end

      // ----------------------------------------------------------------------
      // Load advance, the first shift pulse follows
      ST_LOAD: begin
        if (abort_r) begin
          state_nxt   = ST_IDLE;
          done_nxt    = 1'b1;
          aborted_nxt = 1'b1;
        end else begin
          state_nxt  = ST_SHIFT;
          edge_nxt   = '0;
          resume_nxt = 1'b0;
          // The select follows the first restore word into its register, so
          // the chain inputs never show the register before it is loaded
          restore_sel_nxt = restore_r;
          // Compression keeps the slot grid of the window
          if (comp) begin
            strobe_nxt = pos_wrap && !(last_phase && (edge_last == '0));
          end else begin
            pos_nxt      = '0;
            pos_last_nxt = period_last(shift_div);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Shift periods: pulse cycle, advance cycle, idle cycles
      ST_SHIFT: begin
        if (abort_r) begin
          state_nxt   = ST_IDLE;
          done_nxt    = 1'b1;
          aborted_nxt = 1'b1;
        end else begin
          if (pos_r == '0) begin
            edge_nxt         = edge_r + LEN_W'(1);
            sample_nxt       = 1'b1;
            sample_valid_nxt = (phase_r != '0) && !save_r;
            sample_save_nxt  = save_r;
            if (edge_r == edge_last) begin
              sample_ckpt_nxt  = ckpt_phase && !save_r;
              sample_final_nxt = last_phase && !save_r;
              save_nxt         = 1'b0;
              restore_nxt      = 1'b0;
              save_shift_nxt   = 1'b0;
              restore_sel_nxt  = 1'b0;
              if (restore_r) begin
                state_nxt = ST_RESTORE;
              end else if (last_phase) begin
                state_nxt = ST_FINAL;
              end else begin
                state_nxt = ST_WIN;
                cap_start_nxt = 1'b1;
                cap_pulse_nxt = 1'b1;
                cap_win_nxt = 1'b1;
                cap_seen_nxt = '0;
                phase_nxt = phase_r + PAT_W'(1);
                ckpt_phase_nxt = (ckpt_phase_r == i_cfg.ckpt_interval - CNT16_W'(1))
                                 ? '0 : ckpt_phase_r + CNT16_W'(1);
                // Compression: the clearing init advance takes this slot
                init_adv_nxt = comp;
                comp_clear_nxt = comp;
                code_hi_nxt = comp && i_cfg.comp_mask_en;
                init_left_nxt = comp ? init_total - INIT_W'(1) : '0;
              end
            end else if (restore_r) begin
              restore_load_nxt = 1'b1;
            end else begin
              adv_nxt     = 1'b1;
              code_lo_nxt = last_stim && (edge_r == edge_last - LEN_W'(1));
            end
          end

          // Request the next pulse for the last cycle of this period
          if ((state_nxt == ST_SHIFT) && (pos_nxt == pos_last_r) && !pos_wrap) begin
            shift_en_nxt = 1'b1;
          end
          if (shift_en_r && pos_wrap) begin
            strobe_nxt = comp && !(last_phase && (edge_r == edge_last));
          end
        end
      end

      // ----------------------------------------------------------------------
      ST_FINAL: begin
        if (abort_r) begin
          state_nxt   = ST_IDLE;
          done_nxt    = 1'b1;
          aborted_nxt = 1'b1;
        end else if (final_seen_r && (ckpt_pend_r == '0)) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // Window cut short, done as scan enable returns
      ST_STOP: begin
        state_nxt   = ST_IDLE;
        done_nxt    = 1'b1;
        aborted_nxt = abort_r;
      end

      // ----------------------------------------------------------------------
      // Restore shifted, the compares of the slice finish
      ST_RESTORE: begin
        if ((ckpt_pend_r == '0) && (final_seen_r || !last_phase)) begin
          slice_done_nxt = 1'b1;
          if (last_phase) begin
            state_nxt = ST_IDLE;
            done_nxt  = 1'b1;
          end else begin
            state_nxt = ST_SUSPEND;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Between slices: every register holds until the next slice
      ST_SUSPEND: begin
        if (abort_r) begin
          state_nxt   = ST_IDLE;
          done_nxt    = 1'b1;
          aborted_nxt = 1'b1;
        end else if (i_resume) begin
          // Settle-only window, then the save shift of this phase
          state_nxt      = ST_WIN;
          cap_start_nxt  = 1'b1;
          cap_win_nxt    = 1'b0;
          cap_seen_nxt   = '0;
          save_nxt       = 1'b1;
          resume_nxt     = 1'b1;
          slice_ckpt_nxt = '0;
          cut_nxt        = 1'b0;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    if (sample_ckpt_nxt) begin
      ckpt_pend_nxt = ckpt_pend_nxt + PEND_W'(1);
    end

    // Checkpoints of this slice
    if (sample_ckpt_nxt && i_if_mode) begin
      slice_ckpt_nxt = slice_ckpt_r + SLICE_W'(1);
    end
    if (i_start) begin
      slice_ckpt_nxt = '0;
      cut_nxt        = 1'b0;
    end

    // Run accepted: return to idle and clear the results of the last run.
    // A run cut by the key-on manager can leave the sequencer in a window
    // whose test mode has gone, so the state is cleared here as well.
    if (i_clear) begin
      state_nxt    = ST_IDLE;
      abort_nxt    = 1'b0;
      pat_done_nxt = '0;
      cut_nxt      = 1'b0;
    end

    // Scan enable is held only while a compression window waits for its load
    if ((state_nxt != ST_WIN) && (state_nxt != ST_PREP)) begin
      se_hold_nxt = 1'b0;
    end

    // No slice state survives the end of a run
    if (state_nxt == ST_IDLE) begin
      save_nxt        = 1'b0;
      resume_nxt      = 1'b0;
      restore_nxt     = 1'b0;
      save_shift_nxt  = 1'b0;
      restore_sel_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      phase_r        <= '0;
      edge_r         <= '0;
      pos_r          <= '0;
      pos_last_r     <= POS_W'(1);
      ckpt_phase_r   <= '0;
      ckpt_pend_r    <= '0;
      reseed_used_r  <= '0;
      init_left_r    <= '0;
      cap_seen_r     <= '0;
      cap_win_r      <= 1'b0;
      abort_r        <= 1'b0;
      final_seen_r   <= 1'b0;
      se_hold_r      <= 1'b0;
      save_r          <= 1'b0;
      resume_r        <= 1'b0;
      restore_r       <= 1'b0;
      restore_due_r   <= 1'b0;
      restore_armed_r <= 1'b0;
      win_age_r       <= 1'b0;
      cut_r           <= 1'b0;
      slice_ckpt_r    <= '0;
      save_started_r  <= 1'b0;
      save_shift_r    <= 1'b0;
      sample_save_r   <= 1'b0;
      restore_start_r <= 1'b0;
      restore_load_r  <= 1'b0;
      restore_sel_r   <= 1'b0;
      slice_done_r    <= 1'b0;
      suspended_r     <= 1'b0;
      adv_r          <= 1'b0;
      init_adv_r     <= 1'b0;
      reseed_r       <= 1'b0;
      comp_clear_r   <= 1'b0;
      sample_r       <= 1'b0;
      sample_valid_r <= 1'b0;
      sample_ckpt_r  <= 1'b0;
      sample_final_r <= 1'b0;
      mask_swap_r    <= 1'b0;
      unload_pat_r   <= '0;
      code_lo_r      <= 1'b0;
      code_hi_r      <= 1'b0;
      misr_clear_r   <= 1'b0;
      shift_en_r     <= 1'b0;
      shift_edge_r   <= 1'b0;
      cap_start_r    <= 1'b0;
      cap_pulse_r    <= 1'b0;
      pat_load_r     <= 1'b0;
      pat_idx_r      <= '0;
      strobe_r       <= 1'b0;
      done_r         <= 1'b0;
      aborted_r      <= 1'b0;
      pat_done_r     <= '0;
    end else begin
      state_r        <= state_nxt;
      phase_r        <= phase_nxt;
      edge_r         <= edge_nxt;
      pos_r          <= pos_nxt;
      pos_last_r     <= pos_last_nxt;
      ckpt_phase_r   <= ckpt_phase_nxt;
      ckpt_pend_r    <= ckpt_pend_nxt;
      reseed_used_r  <= reseed_used_nxt;
      init_left_r    <= init_left_nxt;
      cap_seen_r     <= cap_seen_nxt;
      cap_win_r      <= cap_win_nxt;
      abort_r        <= abort_nxt;
      final_seen_r   <= final_seen_nxt;
      se_hold_r      <= se_hold_nxt;
      save_r          <= save_nxt;
      resume_r        <= resume_nxt;
      restore_r       <= restore_nxt;
      restore_due_r   <= restore_due_nxt;
      restore_armed_r <= restore_armed_nxt;
      win_age_r       <= (state_r == ST_WIN);
      cut_r           <= cut_nxt;
      slice_ckpt_r    <= slice_ckpt_nxt;
      // Point of no return: the first save pulse issued
      save_started_r  <= !(i_clear || i_start || i_resume)
                         && (save_started_r || (shift_go && save_r));
      save_shift_r    <= save_shift_nxt;
      sample_save_r   <= sample_save_nxt;
      restore_start_r <= restore_start_nxt;
      restore_load_r  <= restore_load_nxt;
      restore_sel_r   <= restore_sel_nxt;
      slice_done_r    <= slice_done_nxt;
      suspended_r     <= (state_nxt == ST_SUSPEND);
      adv_r          <= adv_nxt;
      init_adv_r     <= init_adv_nxt;
      reseed_r       <= reseed_nxt;
      comp_clear_r   <= comp_clear_nxt;
      sample_r       <= sample_nxt;
      sample_valid_r <= sample_valid_nxt;
      sample_ckpt_r  <= sample_ckpt_nxt;
      sample_final_r <= sample_final_nxt;
      mask_swap_r    <= mask_swap_nxt;
      unload_pat_r   <= unload_pat_nxt;
      code_lo_r      <= code_lo_nxt;
      code_hi_r      <= code_hi_nxt;
      misr_clear_r   <= misr_clear_nxt;
      shift_en_r     <= shift_en_nxt;
      shift_edge_r   <= shift_go;
      cap_start_r    <= cap_start_nxt;
      cap_pulse_r    <= cap_pulse_nxt;
      pat_load_r     <= pat_load_nxt;
      pat_idx_r      <= pat_idx_nxt;
      strobe_r       <= strobe_nxt;
      done_r         <= done_nxt;
      aborted_r      <= aborted_nxt;
      pat_done_r     <= pat_done_nxt;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_shift_en      = {NUM_DOMAINS{shift_go}};
  assign o_shift_edge    = shift_edge_r;
  assign o_done          = done_r;
  assign o_aborted       = aborted_r;
  assign o_pat_done      = pat_done_r;
  assign o_adv           = adv_r;
  assign o_init_adv      = init_adv_r;
  assign o_reseed        = reseed_r;
  assign o_comp_clear    = comp_clear_r;
  assign o_sample        = sample_r;
  assign o_sample_valid  = sample_valid_r;
  assign o_sample_ckpt   = sample_ckpt_r;
  assign o_sample_final  = sample_final_r;
  assign o_mask_swap     = mask_swap_r;
  assign o_unload_pat    = unload_pat_r;
  assign o_mask_code_lo  = code_lo_r;
  assign o_mask_code_hi  = code_hi_r;
  assign o_misr_clear    = misr_clear_r;
  assign o_cap_start     = cap_start_r;
  assign o_cap_pulse     = cap_pulse_r;
  assign o_cap_abort     = stop_now;
  assign o_scan_en_hold  = se_hold_r;
  assign o_pat_load      = pat_load_r;
  assign o_pat_idx       = pat_idx_r;
  assign o_tester_strobe = strobe_r;
  assign o_save_started  = save_started_r;
  assign o_save_shift    = save_shift_r;
  assign o_sample_save   = sample_save_r;
  assign o_restore_start = restore_start_r;
  assign o_restore_load  = restore_load_r;
  assign o_restore_sel   = restore_sel_r;
  assign o_slice_done    = slice_done_r;
  assign o_suspended     = suspended_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int unsigned GAP_W = 10;

  logic [  LEN_W:0] adv_count_r;
  logic [  LEN_W:0] edge_count_r;
  logic [GAP_W-1:0] gap_cycles_r;
  logic             stall_r;
  logic             default_timing;
  logic             strobe_q_r;
  logic             shadow_q_r;
  logic             swap_armed_r;

  always_ff @(posedge i_clk) begin
    strobe_q_r <= o_tester_strobe;
    shadow_q_r <= i_shadow_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adv_count_r  <= '0;
      edge_count_r <= '0;
      gap_cycles_r <= '0;
      stall_r      <= 1'b0;
    end else begin
      if (o_pat_load) begin
        adv_count_r <= (LEN_W + 1)'(1);
      end else if (o_adv) begin
        adv_count_r <= adv_count_r + 1'b1;
      end
      // A resumed save counts from its own first edge
      if (o_pat_load || i_resume) begin
        edge_count_r <= '0;
      end else if (o_shift_edge) begin
        edge_count_r <= edge_count_r + 1'b1;
      end
      if (o_shift_edge) begin
        gap_cycles_r <= '0;
      end else if (gap_cycles_r != '1) begin
        gap_cycles_r <= gap_cycles_r + 1'b1;
      end
      if (o_cap_start) begin
        stall_r <= 1'b0;
      end else if ((state_r == ST_WIN) && cap_ready && !load_ok) begin
        stall_r <= 1'b1;
      end
    end
  end

  // Mask swap of each unload
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_armed_r <= 1'b0;
    end else begin
      if (i_start || (o_sample && !o_adv && !o_restore_sel)) begin
        swap_armed_r <= 1'b0;
      end else if (o_mask_swap) begin
        swap_armed_r <= 1'b1;
      end
    end
  end

  // Compression grid observers
  logic             ring_step;
  logic             stretch_now;
  logic [GAP_W-1:0] period_n;
  logic [GAP_W-1:0] window_exp;
  logic [GAP_W-1:0] step_gap_r;
  logic [GAP_W-1:0] seed_gap_r;
  logic             step_seen_r;
  logic             stretch_r;
  logic             div_moved_r;
  div_e             div_q_r;
  logic [GAP_W-1:0] period_len_r;
  logic             lo_armed_r;
  logic [ INIT_W:0] inits_r;

  assign ring_step   = o_adv || o_init_adv;
  assign period_n    = GAP_W'(period_last(i_div)) + GAP_W'(1);
  assign window_exp  = GAP_W'(init_total + 1'b1) * period_n;
  // Load slot of the window reached while the window still waits
  assign stretch_now = comp && (state_r == ST_WIN) && grid_ok && !load_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_gap_r   <= '0;
      seed_gap_r   <= '0;
      step_seen_r  <= 1'b0;
      stretch_r    <= 1'b0;
      div_moved_r  <= 1'b0;
      div_q_r      <= DIV_2;
      period_len_r <= '0;
      lo_armed_r   <= 1'b0;
      inits_r      <= '0;
    end else begin
      div_q_r <= i_div;
      if (ring_step) begin
        step_gap_r <= GAP_W'(1);
      end else if (step_gap_r != '1) begin
        step_gap_r <= step_gap_r + 1'b1;
      end
      if (o_reseed) begin
        seed_gap_r <= GAP_W'(1);
      end else if (seed_gap_r != '1) begin
        seed_gap_r <= seed_gap_r + 1'b1;
      end
      if (i_start) begin
        step_seen_r <= 1'b0;
      end else if (ring_step) begin
        step_seen_r <= 1'b1;
      end
      // With one init advance the load slot can fall in the window's first
      // cycle, so a stretch there wins over the window start
      if (stretch_now) begin
        stretch_r <= 1'b1;
      end else if (o_cap_start) begin
        stretch_r <= 1'b0;
      end
      // Soft start changes the divide between shift edges. A window is
      // measured only when one divide was in force from its cycle 0 on.
      if (o_shift_edge || o_reseed) begin
        div_moved_r <= (pos_last_r != period_last(i_div));
      end else if (i_div != div_q_r) begin
        div_moved_r <= 1'b1;
      end
      if (pos_wrap) begin
        period_len_r <= GAP_W'(pos_last_r) + GAP_W'(1);
      end
      if (i_start || o_comp_clear) begin
        lo_armed_r <= 1'b0;
      end else if (o_mask_code_lo) begin
        lo_armed_r <= 1'b1;
      end
      if (o_comp_clear) begin
        inits_r <= (INIT_W + 1)'(1);
      end else if (o_init_adv) begin
        inits_r <= inits_r + 1'b1;
      end
    end
  end

  // In-field observers
  logic             restore_sample_r;
  logic             restore_sel_q_r;
  logic             restore_load_q_r;
  logic             restore_open_r;
  logic [  LEN_W:0] restore_loads_r;
  logic [      1:0] start_age_r;
  logic             slice_restored_r;

  always_ff @(posedge i_clk) begin
    restore_sel_q_r <= o_restore_sel;
    restore_load_q_r <= o_restore_load;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_sample_r <= 1'b0;
      restore_open_r   <= 1'b0;
      restore_loads_r  <= '0;
      start_age_r      <= '0;
      slice_restored_r <= 1'b0;
    end else begin
      restore_sample_r <= (state_r == ST_SHIFT) && (pos_r == '0) && restore_r && !abort_r;
      if (o_restore_start) begin
        restore_open_r  <= 1'b1;
        restore_loads_r <= '0;
        start_age_r     <= 2'd1;
      end else begin
        if (o_slice_done || (state_r == ST_IDLE)) begin
          restore_open_r <= 1'b0;
        end
        if (o_restore_load) begin
          restore_loads_r <= restore_loads_r + 1'b1;
        end
        if (start_age_r != '1) begin
          start_age_r <= start_age_r + 1'b1;
        end
      end
      if (i_start || i_resume || i_clear) begin
        slice_restored_r <= 1'b0;
      end else if (restore_sample_r && !o_restore_sel) begin
        slice_restored_r <= 1'b1;
      end
    end
  end

  // N = 2, pre_settle 2, gap 1, post_settle 2, double pulses, LBIST
  assign default_timing = !comp && (i_div == DIV_2) && (i_cfg.pre_settle == 4'd2)
                          && (i_cfg.gap == 4'd1) && (i_cfg.post_settle == 4'd2)
                          && (i_cfg.pulse_mode == {NUM_DOMAINS{PULSE_DOUBLE}});

  // Exactly L stimulus advances and L shift edges per pattern. A restore
  // steps the ring only at its load advance, and the save after the resume
  // completes the L advances of that pattern.
  a_adv_per_pattern :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample && !o_adv && !o_restore_sel && !restore_sample_r
    |-> adv_count_r == (LEN_W + 1)'(i_cfg.shift_len));

  a_edges_per_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample && !o_adv && !o_restore_sel |-> edge_count_r == (LEN_W + 1)'(i_cfg.shift_len));

  // Window of the default timing within 9N, not counting a suspension
  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shift_edge && (edge_count_r == '0) && (phase_r != '0) && default_timing && !stall_r
    && !save_r |-> gap_cycles_r + 1'b1 <= GAP_W'(18));

  // Ring controls never meet
  a_adv_reseed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_adv && o_reseed));

  a_adv_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_adv && o_init_adv));

  a_clear_with_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_comp_clear |-> o_init_adv && !o_adv && !o_reseed && comp);

  a_reseed_from_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reseed |-> shadow_q_r);

  // Tester strobe one cycle ahead of every ring step in compression mode
  a_strobe_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp && (o_adv || o_init_adv) |-> strobe_q_r);

  a_strobe_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tester_strobe && !abort_r && !i_abort |=> o_adv || o_init_adv);

  // Handshakes
  a_ckpt_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ckpt_done |-> ckpt_pend_r != '0);

  a_cap_done_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_cap_done |-> state_r == ST_WIN);

  a_cap_done_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cap_done == '0) || (&i_cap_done));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_clear_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && i_start));

  a_clear_results :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |=> (state_r == ST_IDLE) && (o_pat_done == '0));

  // Abort: no shift pulse, and the stop holds until the run ends
  a_abort_no_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_abort |-> o_shift_en == '0);

  a_abort_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cap_abort && (state_r != ST_IDLE) && !i_clear |=> o_cap_abort || (state_r == ST_IDLE));

  // Masks: no unload starts while its record may still be on the stream
  a_swap_record_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mask_swap |-> i_mask_pending || (i_mask_taken >= i_cfg.mask_count));

  a_swap_before_unload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample && o_sample_valid |-> swap_armed_r);

  a_swap_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mask_swap |-> !swap_armed_r);

  // Compression: every ring step in the advance slot, one shift period
  // after the last, a later slot only for the load of a stretched window
  a_step_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp && ring_step |-> pos_r == POS_W'(1));

  a_step_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp && ring_step && step_seen_r
    |-> (step_gap_r == period_len_r) || (o_pat_load && stretch_r));

  // Compression window of exactly (I + 1)N when not stretched
  a_comp_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp && o_shift_edge && (edge_count_r == '0) && (phase_r != '0) && !stretch_r
    && !div_moved_r |-> gap_cycles_r + 1'b1 == window_exp);

  a_comp_first_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp && o_shift_edge && (edge_count_r == '0) && (phase_r == '0) && !stretch_r
    && !div_moved_r |-> seed_gap_r == window_exp);

  // Init advances of the window, the clearing one first
  a_init_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp && o_pat_load |-> inits_r == (INIT_W + 1)'(init_total));

  a_two_inits_with_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp && i_cfg.comp_mask_en |-> init_total >= INIT_W'(2));

  // Mask code: low byte on the last stimulus advance, high byte on the clear
  a_code_hi_on_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mask_code_hi |-> o_comp_clear && i_cfg.comp_mask_en);

  a_code_hi_every_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_comp_clear && i_cfg.comp_mask_en |-> o_mask_code_hi);

  a_code_lo_on_stimulus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mask_code_lo |-> o_adv && comp && i_cfg.comp_mask_en && !lo_armed_r);

  a_code_lo_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lo_armed_r && ring_step |-> o_comp_clear);

  a_code_lo_before_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_comp_clear && i_cfg.comp_mask_en && (phase_r != '0) |-> lo_armed_r);

  // Scan enable held only in a compression window
  a_hold_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_scan_en_hold |-> comp && ((state_r == ST_WIN) || (state_r == ST_PREP)));

  a_sample_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sample_valid || o_sample_ckpt || o_sample_final) |-> o_sample);

  // In-field: LBIST only
  a_if_lbist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_if_mode && (state_r != ST_IDLE) |-> !comp);

  // Save samples go to the save buffer only
  a_save_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample_save |-> o_sample && !o_sample_valid && !o_sample_ckpt && !o_sample_final && i_if_mode);

  // Save and restore edges at the save divide
  a_save_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shift_edge && (save_r || restore_r) && (edge_count_r != '0)
    |-> gap_cycles_r + 1'b1 == GAP_W'(period_last(i_save_div)) + GAP_W'(1));

  a_save_shift_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shift_edge |-> o_save_shift == (save_r || restore_r));

  // Point of no return from the first save pulse, and no abort after it
  a_save_started_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_save_started ##1 o_save_started |-> $past(shift_go && save_r));

  a_no_abort_after_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_if_mode && o_save_started && !abort_r |-> !o_cap_abort);

  // The resumed save has its load advance and reseed behind it
  a_resume_no_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resume_r |-> !o_adv && !o_pat_load && !o_reseed && !o_mask_swap);

  // Restore: no ring step but the load advance, its own select, L loads
  a_restore_no_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_restore_sel && !o_pat_load |-> !o_adv && !o_init_adv);

  a_restore_sel_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restore_sel |-> restore_r);

  a_restore_sel_edges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shift_edge |-> o_restore_sel == restore_r);

  // The select rises with the first restore word in its register, a full
  // cycle ahead of the first restore edge, and falls only between edges
  a_restore_sel_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_restore_sel && !restore_sel_q_r |-> restore_load_q_r);

  a_restore_sel_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_restore_sel && restore_sel_q_r |-> !o_shift_edge);

  a_restore_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restore_start |-> !restore_open_r);

  a_restore_load_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_restore_load |-> restore_open_r && (o_restore_sel || o_pat_load) && !o_restore_start);

  a_restore_start_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_restore_load && (restore_loads_r == '0) |-> start_age_r >= 2'd2);

  a_restore_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample && restore_sample_r && !o_restore_sel
    |-> restore_loads_r == (LEN_W + 1)'(i_cfg.shift_len));

  // Slice end only after the restore and the compares of the slice
  a_slice_done_compares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slice_done |-> slice_restored_r && (ckpt_pend_r == '0) && (final_seen_r || !last_phase));

  a_slice_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slice_done |=> !o_slice_done);

  a_final_slice_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_if_mode && o_done && !o_aborted |-> o_slice_done);

  // Suspended: everything held
  a_suspend_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_SUSPEND |-> o_suspended && (o_shift_en == '0) && !o_adv && !o_sample
    && !o_cap_start && !o_reseed && !o_pat_load && !o_restore_load && !o_restore_sel
    && !o_save_shift);

  a_suspended_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_suspended |-> state_r == ST_SUSPEND);
`endif

endmodule
