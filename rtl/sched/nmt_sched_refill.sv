// ============================================================================
// nmt_sched_refill.sv : tenant refills beside the sequencer
// ============================================================================
module nmt_sched_refill
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;
  import nmt_flowtab_pkg::flow_status_t;
  import nmt_sched_pkg::*;
#(
    parameter int unsigned DEPTH  = REFILL_DEPTH,
    parameter int unsigned PROBES = 3
) (
    input logic   clk,
    input logic   rst_n,
    input cycle_t now,

    // Refills started by the sequencer, in logical order. A decision reserves
    // its entry in its decision cycle and fills it once its tenant is known.
    input  logic            reserve_valid,
    input  cycle_t          reserve_start,
    input  logic            post_valid,
    input  logic            post_fill,
    input  refill_request_t post,
    output logic            post_room,

    // Entries that the event lane holds in logical order for a post-grant
    // event, and fills once it knows whether the tenant refills. A void
    // entry is freed without a result.
    input  logic            hold_valid,
    input  refill_request_t hold,
    output logic            hold_ready,
    input  logic            hold_fill,
    input  logic            hold_void,

    // Event lane job on a listed tenant whose flow tag or push is still due
    input tenant_id_t lane_tenant,
    input logic       lane_tag_pending,
    input logic       lane_push_pending,

    // Tenants with a refill in flight
    input  tenant_id_t probe_tenant[PROBES],
    output logic       probe_busy  [PROBES],

    // Oldest refill whose outcome is due and not yet queued
    output logic   late,
    output cycle_t late_due,

    // Token bucket outcome of each decision's grant, in decision order
    input logic           bucket_valid,
    input logic           bucket_wait,
    input grant_release_t bucket_release,

    // Record changes for the sequencer
    output logic           result_valid,
    output refill_result_t result,
    input  logic           result_done,

    // Tag unit
    output logic       vt_req_valid,
    input  logic       vt_req_ready,
    output vtime_op_e  vt_req_op,
    output tenant_id_t vt_req_parent,
    output len_t       vt_req_len,
    output sigma_t     vt_req_sigma,
    output key_t       vt_req_key,
    output logic       vt_req_wait,
    input  logic       vt_rsp_valid,
    input  key_t       vt_rsp_start_key,

    // Flow list
    output logic          list_req_valid,
    input  logic          list_req_ready,
    output tenant_id_t    list_req_parent,
    output key_t          list_req_key,
    output logic          list_bound_valid,
    output olist_entry_t  list_bound,
    input  logic          list_rsp_valid,
    input  olist_status_e list_rsp_status,
    input  entry_id_t     list_rsp_id,
    input  key_t          list_rsp_key,
    input  logic          list_rsp_bound,

    // Flow table, phase 0
    output logic         flow_rd_valid,
    input  logic         flow_rd_ready,
    output flow_id_t     flow_rd_flow,
    input  logic         flow_rsp_valid,
    input  flow_status_t flow_rsp_status,
    input  len_t         flow_rsp_len,
    input  tag_t         flow_rsp_finish,
    input  inv_weight_t  flow_rsp_inv_weight,
    output logic         flow_wr_valid,
    input  logic         flow_wr_ready,
    output flow_id_t     flow_wr_flow,
    output flow_status_t flow_wr_status,

    // Checker and performance views
    output logic       deferral_taken,
    output tenant_id_t tenant,
    output logic       port_wait
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SHORT_FRAME_SHIFT = 6;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t next_ptr(input ptr_t ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  // --------------------------------------------------------------------------
  // Refills in flight
  // --------------------------------------------------------------------------
  // Entries are allocated at the tail when the sequencer starts a refill and
  // freed at the head once the sequencer has written its result. The tag
  // unit is asked for V_t in entry order, ahead of the list request.
  refill_request_t               entry_q         [DEPTH];
  logic                          valid_q         [DEPTH];
  logic                          filled_q        [DEPTH];
  logic                          key_valid_q     [DEPTH];
  logic                          bucket_pending_q[DEPTH];
  logic                          void_q          [DEPTH];
  ptr_t                          held_q;
  logic                          bucket_wait_q   [DEPTH];
  grant_release_t                bucket_release_q[DEPTH];
  ptr_t                          bucket_index;
  key_t                          key_q           [DEPTH];
  ptr_t                          tail_q;
  ptr_t                          reserved_q;
  ptr_t                          head_q;
  ptr_t                          issue_q;
  ptr_t                          answer_q;
  logic            [COUNT_W-1:0] count_q;
  logic            [COUNT_W-1:0] unissued_q;
  logic                          issue_take;
  logic                          free_head;
  logic                          allocate;
  logic                          fill;
  logic                          hold_take;

  assign post_room  = count_q < COUNT_W'(DEPTH);
  assign hold_ready = post_room && !reserve_valid && !(post_valid && !post_fill);
  assign hold_take  = hold_valid && hold_ready;
  assign allocate   = (reserve_valid || (post_valid && !post_fill) || hold_take) && post_room;
  assign fill       = post_valid && post_fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q     <= '0;
      reserved_q <= '0;
      head_q     <= '0;
      issue_q    <= '0;
      answer_q   <= '0;
      count_q    <= '0;
      unissued_q <= '0;
      for (int unsigned index = 0; index < DEPTH; index++) begin
        valid_q[index]          <= 1'b0;
        filled_q[index]         <= 1'b0;
        key_valid_q[index]      <= 1'b0;
        bucket_pending_q[index] <= 1'b0;
        void_q[index]           <= 1'b0;
      end
    end else begin
      if (allocate) begin
        valid_q[tail_q]          <= 1'b1;
        filled_q[tail_q]         <= !reserve_valid && !hold_take;
        bucket_pending_q[tail_q] <= reserve_valid;
        key_valid_q[tail_q]      <= 1'b0;
        void_q[tail_q]           <= 1'b0;
        tail_q                   <= next_ptr(tail_q);
      end

      if (hold_take) begin
        held_q <= tail_q;
      end

      if (hold_fill) begin
        filled_q[held_q] <= 1'b1;
        void_q[held_q]   <= hold_void;
      end

      if (reserve_valid) begin
        reserved_q <= tail_q;
      end

      if (fill) begin
        filled_q[reserved_q] <= 1'b1;
      end

      if (bucket_valid) begin
        bucket_pending_q[bucket_index] <= 1'b0;
      end

      if (issue_take) begin
        issue_q <= next_ptr(issue_q);
      end

      if (vt_rsp_valid) begin
        key_valid_q[answer_q] <= 1'b1;
        answer_q              <= next_ptr(answer_q);
      end

      if (free_head) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= next_ptr(head_q);
      end

      count_q    <= count_q + COUNT_W'(allocate) - COUNT_W'(free_head);
      unissued_q <= unissued_q + COUNT_W'(allocate) - COUNT_W'(issue_take);
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      entry_q[tail_q] <= hold_take ? hold : post;
      if (reserve_valid) begin
        entry_q[tail_q].start    <= reserve_start;
        entry_q[tail_q].decision <= 1'b1;
      end
    end
    if (fill) begin
      entry_q[reserved_q] <= post;
    end
    if (vt_rsp_valid) begin
      key_q[answer_q] <= vt_rsp_start_key;
    end
    if (bucket_valid) begin
      bucket_wait_q[bucket_index]    <= bucket_wait;
      bucket_release_q[bucket_index] <= bucket_release;
    end
  end

  // Oldest decision still waiting for its bucket outcome
  always_comb begin
    ptr_t index;
    bucket_index = head_q;
    index        = head_q;
    for (int unsigned offset = 0; offset < DEPTH; offset++) begin
      if (bucket_pending_q[index] && !bucket_pending_q[bucket_index]) begin
        bucket_index = index;
      end
      index = next_ptr(index);
    end
  end

  for (genvar probe = 0; probe < PROBES; probe++) begin : g_probe
    always_comb begin
      probe_busy[probe] = 1'b0;
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (valid_q[index] && filled_q[index] && !void_q[index] &&
            (entry_q[index].tenant == probe_tenant[probe])) begin
          probe_busy[probe] = 1'b1;
        end
      end
    end
  end

  // Late outcomes
  // Every open entry counts, not only the head, because a refill allocated
  // behind an entry that the event lane holds can reach its outcome cycle
  // first. The oldest outcome cycle among them is reported.
  cycle_t entry_due[DEPTH];
  cycle_t entry_lag[DEPTH];
  cycle_t late_lag;

  always_comb begin
    late     = 1'b0;
    late_due = '0;
    late_lag = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      entry_due[index] = entry_q[index].start + cycle_t'(N_REF);
      entry_lag[index] = now - entry_due[index];
      if (valid_q[index] && !(filled_q[index] && void_q[index]) && cycle_le(
              entry_due[index], now
          ) && (!late || (entry_lag[index] > late_lag))) begin
        late     = 1'b1;
        late_due = entry_due[index];
        late_lag = entry_lag[index];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head entry steps
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    RF_IDLE,
    RF_DEQ,
    RF_ANSWER,
    RF_CLAMP,
    RF_READ,
    RF_RECORD,
    RF_HEAD,
    RF_POST,
    RF_VOID
  } refill_state_e;

  refill_state_e  state_q;
  key_t           vtime_key;
  flow_id_t       found_q;
  key_t           clamp_key_q;
  refill_result_t result_q;
  flow_status_t   status_q;
  logic           deferral;
  key_t           head_finish_key;
  key_t           head_short_key;
  tag_t           head_short_finish;

  assign vtime_key = key_q[head_q];
  assign tenant = entry_q[head_q].tenant;

  // Deferral test
  // A decision's refill offers the granted flow h as the bound entry, ranked
  // by its shortest next frame. The bound wins exactly when the block
  // specification defers the choice, and then nothing leaves the list.
  assign head_finish_key = tag_key(entry_q[head_q].head_finish);
  assign head_short_finish = entry_q[head_q].head_finish +
      (tag_t'(entry_q[head_q].head_inv_weight) << SHORT_FRAME_SHIFT);
  assign head_short_key = tag_key(head_short_finish);

  assign list_bound_valid = entry_q[head_q].decision && (state_q == RF_DEQ);
  assign list_bound = '{
          id: entry_id_t'(entry_q[head_q].head_flow),
          rank: head_short_key,
          key: head_finish_key
      };

  assign deferral = list_rsp_bound && entry_q[head_q].decision;

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  logic clamp_request;
  logic issue_request;

  assign clamp_request = state_q == RF_CLAMP;
  assign issue_request = (unissued_q != '0) && filled_q[issue_q] && !clamp_request &&
      !(lane_tag_pending && (entry_q[issue_q].tenant == lane_tenant));
  assign issue_take = issue_request && vt_req_ready;

  always_comb begin
    vt_req_valid  = clamp_request || issue_request;
    vt_req_op     = VT_CLAMP;
    vt_req_parent = entry_q[head_q].tenant;
    vt_req_len    = '0;
    vt_req_sigma  = '0;
    vt_req_key    = clamp_key_q;
    vt_req_wait   = 1'b0;
    if (issue_request) begin
      vt_req_op     = entry_q[issue_q].decision ? VT_CHARGE : VT_READ;
      vt_req_parent = entry_q[issue_q].tenant;
      vt_req_len    = entry_q[issue_q].head_len;
      vt_req_sigma  = entry_q[issue_q].sigma;
      vt_req_key    = '0;
      vt_req_wait   = 1'b1;
    end
  end

  always_comb begin
    list_req_valid  = 1'b0;
    list_req_parent = entry_q[head_q].tenant;
    list_req_key    = vtime_key;
    if (state_q == RF_DEQ) begin
      list_req_valid = key_valid_q[head_q] &&
          !(lane_push_pending && (entry_q[head_q].tenant == lane_tenant));
    end
  end

  assign flow_rd_valid = state_q == RF_READ;
  assign flow_rd_flow  = found_q;
  assign flow_wr_valid = state_q == RF_HEAD;
  assign flow_wr_flow  = found_q;

  always_comb begin
    flow_wr_status       = status_q;
    flow_wr_status.state = FS_HEAD;
  end

  // A decision's result also carries the bucket outcome of its grant
  always_comb begin
    result               = result_q;
    result.grant         = entry_q[head_q].decision;
    result.grant_wait    = bucket_wait_q[head_q];
    result.grant_release = bucket_release_q[head_q];
  end

  assign result_valid = (state_q == RF_POST) && !bucket_pending_q[head_q];
  assign free_head = (result_valid && result_done) || ((state_q == RF_VOID) && key_valid_q[head_q]);

  assign deferral_taken = (state_q == RF_ANSWER) && list_rsp_valid && deferral;

  assign port_wait = (vt_req_valid && !vt_req_ready) || (list_req_valid && !list_req_ready) ||
      (flow_rd_valid && !flow_rd_ready);

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RF_IDLE;
    end else begin
      unique case (state_q)
        RF_IDLE: begin
          if (valid_q[head_q] && filled_q[head_q]) begin
            state_q <= void_q[head_q] ? RF_VOID : RF_DEQ;
          end
        end

        // A void entry still takes its V_t read, so it waits for the answer
        // to keep the answers in entry order.
        RF_VOID: begin
          if (key_valid_q[head_q]) begin
            state_q <= RF_IDLE;
          end
        end

        RF_DEQ: begin
          if (list_req_valid && list_req_ready) begin
            state_q <= RF_ANSWER;
          end
        end

        RF_ANSWER: begin
          if (list_rsp_valid) begin
            if (deferral) begin
              state_q <= RF_POST;
            end else begin
              state_q <= (list_rsp_status == OLS_OK) ? RF_CLAMP : RF_POST;
            end
          end
        end

        RF_CLAMP: begin
          if (vt_req_ready) begin
            state_q <= RF_READ;
          end
        end

        RF_READ: begin
          if (flow_rd_ready) begin
            state_q <= RF_RECORD;
          end
        end

        RF_RECORD: begin
          if (flow_rsp_valid) begin
            state_q <= RF_HEAD;
          end
        end

        RF_HEAD: begin
          if (flow_wr_ready) begin
            state_q <= RF_POST;
          end
        end

        RF_POST: begin
          if (result_valid && result_done) begin
            state_q <= RF_IDLE;
          end
        end

        default: state_q <= RF_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == RF_IDLE) begin
      result_q        <= '0;
      result_q.tenant <= entry_q[head_q].tenant;
      result_q.start  <= entry_q[head_q].start;
    end

    if (state_q == RF_ANSWER && list_rsp_valid) begin
      found_q     <= flow_id_t'(list_rsp_id);
      clamp_key_q <= list_rsp_key;
      if (deferral) begin
        result_q.deferred <= 1'b1;
        result_q.flow     <= entry_q[head_q].head_flow;
      end else if (list_rsp_status == OLS_OK) begin
        result_q.head_valid <= 1'b1;
        result_q.flow       <= flow_id_t'(list_rsp_id);
      end
    end

    if (state_q == RF_RECORD && flow_rsp_valid) begin
      status_q            <= flow_rsp_status;
      result_q.len        <= flow_rsp_len;
      result_q.finish     <= flow_rsp_finish;
      result_q.inv_weight <= flow_rsp_inv_weight;
    end
  end

endmodule
