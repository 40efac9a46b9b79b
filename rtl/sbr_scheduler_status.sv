// Status record of a completed pass, one record held at a time
module sbr_scheduler_status
  import sbr_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_clear,
    input  logic        [NUM_SLOTS-1:0]             i_status_req,
    input  sector_cfg_t [NUM_SLOTS-1:0]             i_sector_cfg,
    input  logic        [NUM_SLOTS-1:0]             i_nbr_in_time,
    input  sector_end_t [NUM_SLOTS-1:0]             i_end_record,
    input  logic        [NUM_SLOTS-1:0][      15:0] i_quality,
    input  pass_e       [NUM_SLOTS-1:0]             i_pass,
    input  logic        [NUM_SLOTS-1:0][       1:0] i_iteration,
    input  logic        [NUM_SLOTS-1:0][STEP_W-1:0] i_nbr_error_bits,
    output logic                                    o_status_valid,
    output status_t                                 o_status,
    input  logic                                    i_status_ready,
    output logic                                    o_accept,
    output logic        [   SLOT_W-1:0]             o_accept_slot
);

  logic                 loaded_r;
  logic    [SLOT_W-1:0] slot_r;
  status_t              record_r;
  logic                 pick_found;
  logic    [SLOT_W-1:0] pick;
  status_t              record;

  always_comb begin
    pick_found = 1'b0;
    pick       = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (i_status_req[slot]) begin
        pick_found = 1'b1;
        pick       = SLOT_W'(slot);
      end
    end
  end

  // Record assembly
  always_comb begin
    record                 = '0;
    record.tag             = i_sector_cfg[pick].tag;
    record.epoch           = i_sector_cfg[pick].epoch;
    record.pass            = i_pass[pick];
    record.iteration       = i_iteration[pick];
    record.sync_fail       = i_end_record[pick].sync_fail;
    record.abort_lock      = i_end_record[pick].abort_lock;
    record.abort_servo     = i_end_record[pick].abort_servo;
    record.abort_overflow  = i_end_record[pick].abort_overflow;
    record.abort_read_gate = i_end_record[pick].abort_read_gate;
    record.nbr_in_time     = i_nbr_in_time[pick];
    record.sync_miss       = i_end_record[pick].sync_miss;
    record.reader_failed   = i_end_record[pick].reader_failed;
    record.end_step        = i_sector_cfg[pick].end_step;
    record.sync_offset     = i_end_record[pick].sync_offset;
    record.erased_steps    = i_end_record[pick].erased_steps;
    record.defect_events   = i_end_record[pick].defect_events;
    record.sync_retries    = 8'(i_end_record[pick].sync_retries);
    record.nbr_error_bits  = i_sector_cfg[pick].nbr_enable ? i_nbr_error_bits[pick] : '0;
    record.mse             = i_end_record[pick].mse;
    record.quality         = i_quality[pick];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      loaded_r <= 1'b0;
    end else if (loaded_r) begin
      if (i_status_ready) loaded_r <= 1'b0;
    end else if (pick_found) begin
      loaded_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!loaded_r && pick_found) begin
      slot_r   <= pick;
      record_r <= record;
    end
  end

  assign o_status_valid = i_rst_n && loaded_r;
  assign o_status       = record_r;
  assign o_accept       = o_status_valid && i_status_ready;
  assign o_accept_slot  = slot_r;

`ifndef SYNTHESIS
  // Checks
  a_status_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_status_valid && !i_status_ready |=> o_status_valid && $stable(
      o_status
  ))
  else $error("sbr_scheduler_status: record changed before it was accepted");

  a_request_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    loaded_r |-> i_status_req[slot_r])
  else $error("sbr_scheduler_status: record held for slot %0d without a request", slot_r);
`endif

endmodule
