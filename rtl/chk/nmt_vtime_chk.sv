// ============================================================================
// nmt_vtime_chk.sv : virtual-time handshake, latency and order checks
// ============================================================================
module nmt_vtime_chk
  import nmt_pkg::*;
  import nmt_vtime_pkg::*;
#(
    parameter int unsigned NUM_TENANTS = 1024,
    parameter int unsigned CTX_W       = 8,
    parameter int unsigned PORTS       = 1
) (
    nmt_vtime_if vt[PORTS]
);

  logic clk;
  logic rst_n;
  logic init_done;
  tag_t class_vtime[CLASSES];

  assign clk         = vt[0].clk;
  assign rst_n       = vt[0].rst_n;
  assign init_done   = vt[0].init_done;
  assign class_vtime = vt[0].class_vtime;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic accept;

    assign accept = vt[p].req_valid && vt[p].req_ready;

    // ------------------------------------------------------------------------
    // Order, latency, reset and walk
    // ------------------------------------------------------------------------
    nmt_fixed_latency_chk #(
        .LATENCY    (VT_LATENCY),
        .OP_W       ($bits(vtime_op_e)),
        .CTX_W      (CTX_W),
        .WALK_CYCLES(NUM_TENANTS),
        .NAME       ("vtime")
    ) u_pipe_chk (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_valid(vt[p].req_valid),
        .req_ready(vt[p].req_ready),
        .req_op   (vt[p].req_op),
        .req_ctx  (vt[p].req_ctx),
        .rsp_valid(vt[p].rsp_valid),
        .rsp_op   (vt[p].rsp_op),
        .rsp_ctx  (vt[p].rsp_ctx),
        .init_done(init_done)
    );

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_request_known :
    assert property (@(posedge clk) disable iff (!rst_n) accept |-> !$isunknown(
        {vt[p].req_op, vt[p].req_level, vt[p].req_parent, vt[p].req_parent_new}
    ))
    else $error("vtime port %0d request fields unknown", p);

    a_request_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept |-> (vt[p].req_op <= VT_CHARGE_PRODUCT) &&
        ((vt[p].req_level == VT_TENANT) ?
         (int'(vt[p].req_parent) < NUM_TENANTS) && (vt[p].req_op != VT_CHARGE_PRODUCT) &&
         ((vt[p].req_op != VT_REBASE) || (int'(vt[p].req_parent_new) < NUM_TENANTS)) :
         (int'(vt[p].req_parent) < CLASSES) && (vt[p].req_op != VT_CLAMP) &&
         ((vt[p].req_op != VT_REBASE) || (int'(vt[p].req_parent_new) < CLASSES))))
    else
      $error(
          "vtime port %0d request op %0d level %0d parent %0d",
          p,
          vt[p].req_op,
          vt[p].req_level,
          vt[p].req_parent
      );

    // Every port is served in the same cycles
    a_ready_shared :
    assert property (@(posedge clk) disable iff (!rst_n) vt[p].req_ready == vt[0].req_ready)
    else $error("vtime port %0d ready differs from port 0", p);

    // ------------------------------------------------------------------------
    // Responses
    // ------------------------------------------------------------------------
    a_response_known :
    assert property (@(posedge clk) disable iff (!rst_n) vt[p].rsp_valid |-> !$isunknown(
        {vt[p].rsp_start, vt[p].rsp_finish}
    ))
    else $error("vtime port %0d response unknown", p);

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    c_back_to_back :
    cover property (@(posedge clk) disable iff (!rst_n)
        accept ##1 accept && (vt[p].req_parent == $past(
        vt[p].req_parent
    )));

    c_rebase :
    cover property (@(posedge clk) disable iff (!rst_n) accept && (vt[p].req_op == VT_REBASE));

    c_charge_product :
    cover property (@(posedge clk) disable iff (!rst_n)
        accept && (vt[p].req_op == VT_CHARGE_PRODUCT));

    if (p > 0) begin : g_pair
      c_same_cycle :
      cover property (@(posedge clk) disable iff (!rst_n)
          accept && vt[0].req_valid && (vt[p].req_level == vt[0].req_level) &&
          (vt[p].req_parent == vt[0].req_parent));

      c_after_lower :
      cover property (@(posedge clk) disable iff (!rst_n)
          vt[0].req_valid && vt[0].req_ready ##1
          accept && (vt[p].req_parent == $past(
          vt[0].req_parent
      )));
    end
  end

  // --------------------------------------------------------------------------
  // Class virtual time never moves back
  // --------------------------------------------------------------------------
  tag_t class_vtime_q[CLASSES];

  always_ff @(posedge clk) begin
    class_vtime_q <= class_vtime;
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    tag_t advance;
    assign advance = class_vtime[c] - class_vtime_q[c];

    a_class_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n || !init_done) !advance[TAG_W-1])
    else $error("class %0d virtual time moved back", c);

    a_window_base :
    assert property (@(posedge clk) disable iff (!rst_n) vt[0].class_window[c][0] == class_vtime[c])
    else $error("class %0d window does not start at the class value", c);

    for (genvar w = 1; w < VT_WINDOW; w++) begin : g_window
      tag_t step;
      assign step = vt[0].class_window[c][w] - vt[0].class_window[c][w-1];

      a_window_order :
      assert property (@(posedge clk) disable iff (!rst_n || !init_done) !step[TAG_W-1])
      else $error("class %0d window entry %0d before entry %0d", c, w, w - 1);
    end
  end

endmodule

`ifndef SYNTHESIS
bind nmt_vtime nmt_vtime_chk #(
    .NUM_TENANTS(NUM_TENANTS),
    .CTX_W      (CTX_W),
    .PORTS      (PORTS)
) u_vtime_chk (.vt(vt));
`endif
