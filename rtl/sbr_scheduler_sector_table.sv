// Sector table. Each slot runs its sector's passes one after the other:
// the first pass, any commanded iterations and, while the sector is held, the
// retries that its zone's policy allows. A pass completes when all its windows
// are issued and sent, which raises a status request, and the next pass starts
// once that record is accepted. Releases follow the windows of the pass after
// which the sector is neither iterated nor held.
module sbr_scheduler_sector_table
  import sbr_pkg::*;
#(
    parameter int COUNT_W = 10
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_clear,
    input  logic                                         i_drain,
    // Sector records
    input  logic                                         i_sector_start_valid,
    // Only some fields of the records and sent descriptors are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sector_start_t                                i_sector_start,
    input  logic                                         i_sector_end_valid,
    input  sector_end_t                                  i_sector_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  NUM_SLOTS-1:0][ STEP_W-1:0] i_buf_written,
    output sector_cfg_t   [  NUM_SLOTS-1:0]              o_sector_cfg,
    // Slot offer
    output logic                                         o_slot_free_valid,
    output logic          [     SLOT_W-1:0]              o_slot_free,
    input  logic                                         i_slot_take,
    // Retry policy of the prepared command's zone
    input  logic                                         i_policy_valid,
    input  logic          [     SLOT_W-1:0]              i_policy_slot,
    input  retry_policy_t                                i_policy,
    // Retry commands
    input  logic                                         i_retry_valid,
    input  retry_t                                       i_retry,
    output logic                                         o_retry_ready,
    output logic                                         o_ev_retry_reject,
    // Passes towards the window generators and issue
    output logic          [  NUM_SLOTS-1:0]              o_pass_start,
    output logic          [  NUM_SLOTS-1:0][        1:0] o_kind_enable,
    output logic          [  NUM_SLOTS-1:0]              o_run,
    output pass_e         [  NUM_SLOTS-1:0]              o_pass,
    output logic          [  NUM_SLOTS-1:0][        1:0] o_iteration,
    output logic          [  NUM_SLOTS-1:0]              o_apriori,
    output logic          [  NUM_SLOTS-1:0][        1:0] o_rank,
    input  logic          [2*NUM_SLOTS-1:0]              i_all_issued,
    input  logic          [2*NUM_SLOTS-1:0][COUNT_W-1:0] i_issued,
    input  logic          [  NUM_SLOTS-1:0]              i_dec_busy,
    // Sent windows
    input  logic                                         i_window_sent_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  win_desc_t                                    i_window_sent_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [           15:0]              i_window_quality,
    // Releases
    output logic                                         o_release_valid,
    output logic          [     SLOT_W-1:0]              o_release_slot,
    output logic          [     STEP_W-1:0]              o_release_step,
    // Status records
    output logic          [  NUM_SLOTS-1:0]              o_status_req,
    input  logic                                         i_status_accept,
    input  logic          [     SLOT_W-1:0]              i_status_slot,
    output logic          [  NUM_SLOTS-1:0]              o_nbr_in_time,
    output sector_end_t   [  NUM_SLOTS-1:0]              o_end_record,
    output logic          [  NUM_SLOTS-1:0][       15:0] o_quality
);

  localparam int SETTLE = 4;
  localparam int END_DELAY = 8;
  localparam int CLOSE_WAIT = NUM_SEGMENTS + 4;
  localparam int CLOSE_W = $clog2(CLOSE_WAIT + 1);
  localparam logic [STEP_W-1:0] RELEASE_ALL = '1;

  typedef enum logic [2:0] {
    ST_FREE,
    ST_TAKEN,
    ST_ACTIVE,
    ST_HELD,
    ST_CLOSING
  } slot_state_e;

  typedef enum logic [1:0] {
    NEXT_ITER,
    NEXT_HOLD,
    NEXT_DONE
  } next_e;

  logic                                                      active_r;
  slot_state_e   [NUM_SLOTS-1:0]                             state_r;
  sector_cfg_t   [NUM_SLOTS-1:0]                             cfg_r;
  logic          [NUM_SLOTS-1:0]                             hold_r;
  logic          [NUM_SLOTS-1:0]                             nbr_in_time_r;
  sector_end_t   [NUM_SLOTS-1:0]                             end_r;
  logic          [NUM_SLOTS-1:0]                             end_wait_r;
  logic          [NUM_SLOTS-1:0][          2:0]              end_count_r;
  pass_e         [NUM_SLOTS-1:0]                             pass_r;
  logic          [NUM_SLOTS-1:0][          1:0]              iteration_r;
  logic          [NUM_SLOTS-1:0]                             running_r;
  logic          [NUM_SLOTS-1:0][          2:0]              settle_r;
  logic          [NUM_SLOTS-1:0]                             start_pending_r;
  logic          [NUM_SLOTS-1:0]                             status_req_r;
  next_e         [NUM_SLOTS-1:0]                             next_r;
  logic          [NUM_SLOTS-1:0]                             final_r;
  logic          [NUM_SLOTS-1:0][  CLOSE_W-1:0]              close_count_r;
  logic          [NUM_SLOTS-1:0][NUM_SLOTS-1:0]              older_r;

  // Retry policy and the command's own mode and scale
  retry_policy_t [NUM_SLOTS-1:0]                             policy_r;
  mode_e         [NUM_SLOTS-1:0]                             cmd_mode_r;
  logic          [NUM_SLOTS-1:0][          3:0]              cmd_scale_r;
  logic          [NUM_SLOTS-1:0][          1:0]              retries_done_r;
  logic          [NUM_SLOTS-1:0]                             retry_apriori_r;

  // Sent windows, kind 0 is single, pair or lower and kind 1 upper
  logic          [NUM_SLOTS-1:0][          1:0][COUNT_W-1:0] sent_count_r;
  logic          [NUM_SLOTS-1:0][          1:0][ STEP_W-1:0] sent_next_r;
  logic          [NUM_SLOTS-1:0][          1:0][ STEP_W-1:0] floor_r;
  logic          [NUM_SLOTS-1:0][         15:0]              quality_r;
  logic          [NUM_SLOTS-1:0][   STEP_W-1:0]              released_r;

  logic          [NUM_SLOTS-1:0]                             complete;
  logic          [NUM_SLOTS-1:0]                             releasing;
  logic          [NUM_SLOTS-1:0][   STEP_W-1:0]              release_cand;
  logic          [NUM_SLOTS-1:0]                             release_due;
  logic                                                      release_any;
  logic          [   SLOT_W-1:0]                             release_pick;
  logic          [NUM_SLOTS-1:0]                             pass_start;
  logic                                                      retry_accept;
  logic                                                      retry_found;
  logic          [   SLOT_W-1:0]                             retry_slot;
  logic          [NUM_SLOTS-1:0][          1:0]              retry_limit;
  logic          [NUM_SLOTS-1:0]                             retry_left;
  logic          [NUM_SLOTS-1:0]                             hold_ends;
  logic                                                      retry_run;
  logic                                                      retry_release;
  retry_action_e                                             retry_action;
  mode_e                                                     retry_mode;
  logic          [          3:0]                             retry_scale;
  logic                                                      retry_apriori;
  logic                                                      free_any;
  logic          [   SLOT_W-1:0]                             free_pick;
  logic                                                      sent_upper;
  logic          [   SLOT_W-1:0]                             sent_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else active_r <= 1'b1;
  end

  // Slot offer
  always_comb begin
    free_any  = 1'b0;
    free_pick = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (state_r[slot] == ST_FREE) begin
        free_any  = 1'b1;
        free_pick = SLOT_W'(slot);
      end
    end
  end

  assign o_slot_free_valid = i_rst_n && active_r && free_any;
  assign o_slot_free       = free_pick;

  // Retry lookup by tag among held sectors
  assign o_retry_ready     = i_rst_n && active_r && !i_drain;
  assign retry_accept      = i_retry_valid && o_retry_ready;

  always_comb begin
    retry_found = 1'b0;
    retry_slot  = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (state_r[slot] == ST_HELD && cfg_r[slot].tag == i_retry.tag) begin
        retry_found = 1'b1;
        retry_slot  = SLOT_W'(slot);
      end
    end
  end

  // Retries allowed by each slot's policy
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      retry_limit[slot] = (policy_r[slot].retries == '0) ? 2'd1 : policy_r[slot].retries;
      retry_left[slot]  = retries_done_r[slot] < retry_limit[slot];
      hold_ends[slot]   = !retry_left[slot] && !policy_r[slot].keep;
    end
  end

  // What an accepted retry does
  assign retry_release = retry_accept && retry_found && i_retry.release_hold;
  assign retry_run = retry_accept && retry_found && !i_retry.release_hold && retry_left[retry_slot];
  assign retry_action = policy_r[retry_slot].action[retries_done_r[retry_slot]];

  always_comb begin
    case (retry_action)
      RETRY_THREE: begin
        retry_mode    = MODE_THREE;
        retry_scale   = cmd_scale_r[retry_slot];
        retry_apriori = 1'b0;
      end
      RETRY_SCALE: begin
        retry_mode    = cmd_mode_r[retry_slot];
        retry_scale   = policy_r[retry_slot].scale;
        retry_apriori = 1'b0;
      end
      RETRY_APRIORI: begin
        retry_mode    = cmd_mode_r[retry_slot];
        retry_scale   = cmd_scale_r[retry_slot];
        retry_apriori = 1'b1;
      end
      default: begin
        retry_mode    = i_retry.mode;
        retry_scale   = i_retry.llr_scale;
        retry_apriori = i_retry.apriori;
      end
    endcase
  end

  // Pass completion and what follows it
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      logic kinds_done;
      kinds_done = 1'b1;
      for (int kind = 0; kind < 2; kind++) begin
        kinds_done = kinds_done && i_all_issued[2*slot+kind] &&
            sent_count_r[slot][kind] == i_issued[2*slot+kind];
      end
      complete[slot] = state_r[slot] == ST_ACTIVE && running_r[slot] && settle_r[slot] == '0 &&
          cfg_r[slot].ended && kinds_done;
      pass_start[slot] = state_r[slot] == ST_ACTIVE && start_pending_r[slot] && !i_dec_busy[slot];

      case (pass_r[slot])
        PASS_FIRST: begin
          releasing[slot] = !hold_r[slot] && (cfg_r[slot].iterations == '0 || cfg_r[slot].aborted);
        end
        PASS_ITER: begin
          releasing[slot] = !hold_r[slot] && iteration_r[slot] == cfg_r[slot].iterations;
        end
        default: begin
          releasing[slot] = hold_ends[slot];
        end
      endcase
    end
  end

  // Release step of every slot, the lowest of the kinds in use
  always_comb begin
    release_any  = 1'b0;
    release_pick = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      logic [STEP_W-1:0] lowest;
      lowest = floor_r[slot][0];
      if (cfg_r[slot].mode == MODE_THREE && floor_r[slot][1] < lowest) lowest = floor_r[slot][1];
      if (final_r[slot]) begin
        release_cand[slot] = RELEASE_ALL;
      end else if (state_r[slot] == ST_ACTIVE && running_r[slot] && releasing[slot]) begin
        release_cand[slot] = lowest;
      end else begin
        release_cand[slot] = '0;
      end
      release_due[slot] = release_cand[slot] > released_r[slot];
    end
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (release_due[slot]) begin
        release_any  = 1'b1;
        release_pick = SLOT_W'(slot);
      end
    end
  end

  assign sent_slot  = i_window_sent_desc.slot;
  assign sent_upper = i_window_sent_desc.sub == SUB_UPPER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r           <= {NUM_SLOTS{ST_FREE}};
      cfg_r             <= '0;
      hold_r            <= '0;
      end_wait_r        <= '0;
      end_count_r       <= '0;
      running_r         <= '0;
      settle_r          <= '0;
      start_pending_r   <= '0;
      status_req_r      <= '0;
      final_r           <= '0;
      close_count_r     <= '0;
      older_r           <= '0;
      sent_count_r      <= '0;
      quality_r         <= '0;
      released_r        <= '0;
      policy_r          <= '0;
      cmd_mode_r        <= {NUM_SLOTS{MODE_ONE}};
      cmd_scale_r       <= '0;
      retries_done_r    <= '0;
      retry_apriori_r   <= '0;
      o_release_valid   <= 1'b0;
      o_ev_retry_reject <= 1'b0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        pass_r[slot]  <= PASS_FIRST;
        next_r[slot]  <= NEXT_DONE;
        floor_r[slot] <= '0;
      end
    end else begin
      o_ev_retry_reject <= retry_accept && !retry_release && !retry_run;
      o_release_valid   <= release_any;

      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (settle_r[slot] != '0) settle_r[slot] <= settle_r[slot] - 1'b1;

        // Slot taken by command preparation, policy from the zone snapshot
        if (i_slot_take && o_slot_free_valid && free_pick == SLOT_W'(slot)) begin
          state_r[slot]  <= ST_TAKEN;
          policy_r[slot] <= '0;
        end
        if (i_policy_valid && i_policy_slot == SLOT_W'(slot) && state_r[slot] == ST_TAKEN) begin
          policy_r[slot] <= i_policy;
        end

        // Sector start
        if (i_sector_start_valid && i_sector_start.slot == SLOT_W'(slot)) begin
          state_r[slot] <= ST_ACTIVE;
          cfg_r[slot].valid <= 1'b1;
          cfg_r[slot].tag <= i_sector_start.cmd.tag;
          cfg_r[slot].epoch <= i_sector_start.epoch;
          cfg_r[slot].mode <= i_sector_start.cmd.mode;
          cfg_r[slot].data_len <= i_sector_start.cmd.data_len;
          cfg_r[slot].llr_scale <= i_sector_start.cmd.llr_scale;
          cfg_r[slot].target_own <= i_sector_start.target_own;
          cfg_r[slot].target_iti <= i_sector_start.target_iti;
          cfg_r[slot].var_sync <= i_sector_start.var_sync;
          cfg_r[slot].var_end <= '0;
          cfg_r[slot].ended <= 1'b0;
          cfg_r[slot].aborted <= 1'b0;
          cfg_r[slot].end_step <= STEP_W'(STEP_BIAS + EDGE_STEPS) + i_sector_start.cmd.data_len;
          cfg_r[slot].iterations <= i_sector_start.cmd.iterations;
          cfg_r[slot].iterations_done <= '0;
          cfg_r[slot].apr_pending <= 1'b0;
          cfg_r[slot].apr_retry <= '0;
          cfg_r[slot].nbr_enable <= i_sector_start.cmd.nbr_enable;
          cmd_mode_r[slot] <= i_sector_start.cmd.mode;
          cmd_scale_r[slot] <= i_sector_start.cmd.llr_scale;
          retries_done_r[slot] <= '0;
          retry_apriori_r[slot] <= 1'b0;
          hold_r[slot] <= i_sector_start.cmd.hold;
          nbr_in_time_r[slot] <= i_sector_start.nbr_in_time;
          pass_r[slot] <= PASS_FIRST;
          iteration_r[slot] <= '0;
          start_pending_r[slot] <= 1'b1;
          final_r[slot] <= 1'b0;
          released_r[slot] <= '0;
          end_wait_r[slot] <= 1'b0;
          for (int other = 0; other < NUM_SLOTS; other++) begin
            older_r[slot][other] <= 1'b0;
            older_r[other][slot] <= other != slot;
          end
        end

        // Sector end, final after the buffer has flushed
        if (i_sector_end_valid && i_sector_end.slot == SLOT_W'(slot)) begin
          end_r[slot]       <= i_sector_end;
          end_wait_r[slot]  <= 1'b1;
          end_count_r[slot] <= 3'(END_DELAY - 1);
        end else if (end_wait_r[slot]) begin
          if (end_count_r[slot] != '0) begin
            end_count_r[slot] <= end_count_r[slot] - 1'b1;
          end else begin
            logic aborted;
            aborted = end_r[slot].sync_fail || end_r[slot].abort_lock ||
                end_r[slot].abort_servo || end_r[slot].abort_overflow ||
                end_r[slot].abort_read_gate;
            end_wait_r[slot]    <= 1'b0;
            cfg_r[slot].ended   <= 1'b1;
            cfg_r[slot].aborted <= aborted;
            cfg_r[slot].var_end <= end_r[slot].var_end;
            if (aborted) begin
              cfg_r[slot].end_step <= (end_r[slot].end_step < i_buf_written[slot]) ?
                  end_r[slot].end_step : i_buf_written[slot];
            end
          end
        end

        // A drain stops the samples, neighbor words and a-priori of every
        // sector in flight, so each one is ended as aborted at step 0. The
        // lanes then erase every step and no context waits for data that
        // will not come. An end record during the drain changes nothing.
        if (i_drain && (cfg_r[slot].valid ||
                        (i_sector_start_valid && i_sector_start.slot == SLOT_W'(slot)))) begin
          cfg_r[slot].ended    <= 1'b1;
          cfg_r[slot].aborted  <= 1'b1;
          cfg_r[slot].end_step <= '0;
        end

        // Pass start
        if (pass_start[slot]) begin
          start_pending_r[slot] <= 1'b0;
          running_r[slot]       <= 1'b1;
          settle_r[slot]        <= 3'(SETTLE);
          quality_r[slot]       <= '0;
          for (int kind = 0; kind < 2; kind++) begin
            sent_count_r[slot][kind] <= '0;
            sent_next_r[slot][kind]  <= STEP_W'(STEP_BIAS);
            floor_r[slot][kind]      <= '0;
          end
        end

        // Pass completion
        if (complete[slot]) begin
          running_r[slot]    <= 1'b0;
          status_req_r[slot] <= 1'b1;
          if (pass_r[slot] == PASS_ITER) begin
            cfg_r[slot].iterations_done <= cfg_r[slot].iterations_done + 1'b1;
          end
          if (pass_r[slot] != PASS_RETRY && !cfg_r[slot].aborted &&
              iteration_r[slot] < cfg_r[slot].iterations) begin
            next_r[slot]            <= NEXT_ITER;
            cfg_r[slot].apr_pending <= 1'b1;
          end else begin
            cfg_r[slot].apr_pending <= 1'b0;
            cfg_r[slot].apr_retry   <= '0;
            if (hold_r[slot] && (pass_r[slot] != PASS_RETRY || !hold_ends[slot])) begin
              next_r[slot] <= NEXT_HOLD;
            end else begin
              next_r[slot]  <= NEXT_DONE;
              final_r[slot] <= 1'b1;
            end
          end
        end

        // Status record accepted
        if (i_status_accept && i_status_slot == SLOT_W'(slot)) begin
          status_req_r[slot] <= 1'b0;
          case (next_r[slot])
            NEXT_ITER: begin
              pass_r[slot]          <= PASS_ITER;
              iteration_r[slot]     <= iteration_r[slot] + 1'b1;
              start_pending_r[slot] <= 1'b1;
            end
            NEXT_HOLD: begin
              state_r[slot] <= ST_HELD;
            end
            default: begin
              state_r[slot]       <= ST_CLOSING;
              close_count_r[slot] <= CLOSE_W'(CLOSE_WAIT);
            end
          endcase
        end

        // Retry of a held sector, or its release without a pass. An aborted
        // sector is not decoded, so its retries never wait for a-priori data.
        if (retry_release && retry_slot == SLOT_W'(slot)) begin
          state_r[slot]       <= ST_CLOSING;
          final_r[slot]       <= 1'b1;
          close_count_r[slot] <= CLOSE_W'(CLOSE_WAIT);
        end else if (retry_run && retry_slot == SLOT_W'(slot)) begin
          logic apriori;
          apriori = retry_apriori && !cfg_r[slot].aborted;
          state_r[slot]           <= ST_ACTIVE;
          pass_r[slot]            <= PASS_RETRY;
          iteration_r[slot]       <= retries_done_r[slot] + 1'b1;
          retries_done_r[slot]    <= retries_done_r[slot] + 1'b1;
          start_pending_r[slot]   <= 1'b1;
          retry_apriori_r[slot]   <= apriori;
          cfg_r[slot].mode        <= retry_mode;
          cfg_r[slot].llr_scale   <= retry_scale;
          cfg_r[slot].apr_pending <= apriori;
          cfg_r[slot].apr_retry   <= apriori ? retries_done_r[slot] + 1'b1 : '0;
        end

        // Closing waits for the final release to reach the buffer's free list
        if (state_r[slot] == ST_CLOSING && released_r[slot] == RELEASE_ALL) begin
          if (close_count_r[slot] != '0) begin
            close_count_r[slot] <= close_count_r[slot] - 1'b1;
          end else begin
            state_r[slot]     <= ST_FREE;
            cfg_r[slot].valid <= 1'b0;
            final_r[slot]     <= 1'b0;
          end
        end

        if (release_any && release_pick == SLOT_W'(slot)) begin
          released_r[slot] <= release_cand[slot];
        end
      end

      // Sent windows
      if (i_window_sent_valid) begin
        sent_count_r[sent_slot][sent_upper] <= sent_count_r[sent_slot][sent_upper] + 1'b1;
        sent_next_r[sent_slot][sent_upper] <= i_window_sent_desc.core_last + 1'b1;
        floor_r[sent_slot][sent_upper] <= i_window_sent_desc.core_last + 1'b1 - STEP_W'(WIN_WARM);
        quality_r[sent_slot] <= (32'(quality_r[sent_slot]) + 32'(i_window_quality) > 32'hffff) ?
            16'hffff : quality_r[sent_slot] + i_window_quality;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_any) begin
      o_release_slot <= release_pick;
      o_release_step <= release_cand[release_pick];
    end
  end

  // Outputs per slot
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      o_pass_start[slot] = pass_start[slot];
      o_kind_enable[slot][0] = 1'b1;
      o_kind_enable[slot][1] = cfg_r[slot].mode == MODE_THREE;
      o_run[slot] = state_r[slot] == ST_ACTIVE && running_r[slot] && settle_r[slot] == '0;
      o_apriori[slot] = pass_r[slot] == PASS_ITER || (pass_r[slot] == PASS_RETRY && retry_apriori_r[slot]);
      o_rank[slot] = '0;
      for (int other = 0; other < NUM_SLOTS; other++) begin
        if (older_r[other][slot] && cfg_r[other].valid) o_rank[slot] = o_rank[slot] + 1'b1;
      end
    end
  end

  assign o_sector_cfg  = cfg_r;
  assign o_pass        = pass_r;
  assign o_iteration   = iteration_r;
  assign o_status_req  = status_req_r;
  assign o_nbr_in_time = nbr_in_time_r;
  assign o_end_record  = end_r;
  assign o_quality     = quality_r;

`ifndef SYNTHESIS
  // Checks
  a_start_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_sector_start_valid |-> state_r[i_sector_start.slot] == ST_TAKEN)
  else
    $error(
        "sbr_scheduler_sector_table: sector start on slot %0d that was not taken",
        i_sector_start.slot
    );

  a_end_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_sector_end_valid |-> state_r[i_sector_end.slot] == ST_ACTIVE &&
      (!cfg_r[i_sector_end.slot].ended || i_drain))
  else
    $error(
        "sbr_scheduler_sector_table: sector end on slot %0d without a running sector",
        i_sector_end.slot
    );

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_slot_take |-> o_slot_free_valid)
  else $error("sbr_scheduler_sector_table: slot taken while none is offered");

  a_sent_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_window_sent_valid |-> state_r[sent_slot] == ST_ACTIVE && running_r[sent_slot])
  else
    $error("sbr_scheduler_sector_table: window sent for slot %0d with no pass running", sent_slot);

  a_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_window_sent_valid |->
      sent_count_r[sent_slot][sent_upper] < i_issued[2*sent_slot+32'(sent_upper)])
  else
    $error("sbr_scheduler_sector_table: window of slot %0d sent more often than issued", sent_slot);

  a_sent_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_window_sent_valid |->
      i_window_sent_desc.core_first == sent_next_r[sent_slot][sent_upper] &&
      i_window_sent_desc.pass == pass_r[sent_slot] &&
      i_window_sent_desc.iteration == iteration_r[sent_slot])
  else
    $error(
        "sbr_scheduler_sector_table: window at core step %0d of slot %0d sent out of order",
        i_window_sent_desc.core_first,
        sent_slot
    );

  a_release_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    release_any |-> release_cand[release_pick] > released_r[release_pick])
  else $error("sbr_scheduler_sector_table: release step moves back");

  a_no_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    release_any |-> state_r[release_pick] != ST_HELD)
  else $error("sbr_scheduler_sector_table: release of a held sector");

  a_status_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (status_req_r & running_r) == '0)
  else $error("sbr_scheduler_sector_table: status request while a pass is running");
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n && !i_clear && i_window_sent_valid) begin
      assert (state_r[sent_slot] == ST_ACTIVE && running_r[sent_slot]);
      assert (sent_count_r[sent_slot][sent_upper] < i_issued[2*sent_slot+32'(sent_upper)]);
      assert (i_window_sent_desc.core_first == sent_next_r[sent_slot][sent_upper]);
    end
  end
`endif

endmodule
