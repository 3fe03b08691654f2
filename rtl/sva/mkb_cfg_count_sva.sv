// Counter checks

`include "mkb_defs.vh"

module mkb_cfg_count_sva (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    write,
    input logic [                             5:0] s_acc_addr,
    input logic [               `MKB_EVT_N*32-1:0] counter_reg,
    input logic [     `MKB_EVT_SRC*`MKB_EVT_N-1:0] s_evt,
    input logic                                    s_old_write,
    input logic [                `MKB_LOG_SRC-1:0] s_log_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the splitter's code and the posted-request rejects are checked
    input logic [`MKB_LOG_SRC*`MKB_LOG_CODE_W-1:0] s_log_code,
    input logic [                  `MKB_EVT_N-1:0] m_evt_any,
    input logic [                  `MKB_REJ_N-1:0] m_reject,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    m_log_old,
    input logic                                    m_log_last_old
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Counters only move up, and stop at all ones, unless cleared
  logic [`MKB_EVT_N*32-1:0] previous_reg;
  logic [`MKB_EVT_N-1:0] cleared_reg;
  logic checking_reg;

  always_ff @(posedge clk) begin
    previous_reg <= counter_reg;
    checking_reg <= rst_n;
    for (int index = 0; index < `MKB_EVT_N; index++) begin
      cleared_reg[index] <= write && (s_acc_addr == 6'(6'h20 + index));
    end
  end

  genvar index;
  generate
    for (index = 0; index < `MKB_EVT_N; index = index + 1) begin : g_counter
      assert_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          checking_reg && !cleared_reg[index] |->
          counter_reg[index*32+:32] >= previous_reg[index*32+:32])
      else
        $error(
            "counter %0d went from %0d to %0d",
            index,
            previous_reg[index*32+:32],
            counter_reg[index*32+:32]
        );
    end
  endgenerate

  // Errors of a write from before the last function reset stay out of the function's view
  // The splitter is the only source of such a write, so an event of the old-link kinds that it
  // alone raises must reach no status, AER bit or message, and a log is flagged old exactly when
  // it is the splitter's log of such an event.
  localparam logic [`MKB_EVT_N-1:0] OLD_KINDS = (`MKB_EVT_N'(1) << `MKB_EVT_UR) |
      (`MKB_EVT_N'(1) << `MKB_EVT_CA) | (`MKB_EVT_N'(1) << `MKB_EVT_BAR0_DROP) |
      (`MKB_EVT_N'(1) << `MKB_EVT_RX_POISONED);

  logic [`MKB_EVT_N-1:0] old_only;
  logic [`MKB_EVT_N-1:0] other_any;
  logic other_posted_ur;
  logic other_posted_ca;
  int lowest_log;
  int highest_log;
  logic split_log_old;

  always_comb begin
    for (int kind = 0; kind < `MKB_EVT_N; kind++) begin
      other_any[kind] = 1'b0;
      for (int source = 0; source < `MKB_EVT_SRC; source++) begin
        if (source != `MKB_EVT_SRC_SPLIT) begin
          other_any[kind] = other_any[kind] | s_evt[source*`MKB_EVT_N+kind];
        end
      end
      old_only[kind] = s_old_write && OLD_KINDS[kind] &&
          s_evt[`MKB_EVT_SRC_SPLIT*`MKB_EVT_N+kind] && !other_any[kind];
    end

    other_posted_ur = 1'b0;
    other_posted_ca = 1'b0;
    for (int source = 0; source < `MKB_EVT_SRC; source++) begin
      if (source != `MKB_EVT_SRC_SPLIT && source != `MKB_EVT_SRC_XLAT) begin
        other_posted_ur = other_posted_ur | s_evt[source*`MKB_EVT_N+`MKB_EVT_UR];
        other_posted_ca = other_posted_ca | s_evt[source*`MKB_EVT_N+`MKB_EVT_CA];
      end
    end

    lowest_log  = -1;
    highest_log = -1;
    for (int source = `MKB_LOG_SRC - 1; source >= 0; source--) begin
      if (s_log_valid[source]) lowest_log = source;
    end
    for (int source = 0; source < `MKB_LOG_SRC; source++) begin
      if (s_log_valid[source]) highest_log = source;
    end
    split_log_old = s_old_write && s_log_valid[`MKB_LOG_SRC_SPLIT] &&
        OLD_KINDS[s_log_code[`MKB_LOG_SRC_SPLIT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W]];
  end

  assert_old_event_hidden :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      |old_only |=> (m_evt_any & $past(
      old_only
  )) == '0)
  else $error("old-link event 0x%04h reached the function", $past(old_only));

  assert_old_reject_hidden :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_old_write && s_evt[`MKB_EVT_SRC_SPLIT*`MKB_EVT_N+`MKB_EVT_UR] && !other_posted_ur |=>
      !m_reject[`MKB_REJ_UR_P]);

  assert_old_ca_hidden :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_old_write && s_evt[`MKB_EVT_SRC_SPLIT*`MKB_EVT_N+`MKB_EVT_CA] && !other_posted_ca |=>
      !m_reject[`MKB_REJ_CA_P]);

  assert_old_log_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lowest_log >= 0 |=> m_log_old == $past(
      lowest_log == `MKB_LOG_SRC_SPLIT && split_log_old
  ));

  assert_old_last_log_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      highest_log >= 0 |=> m_log_last_old == $past(
      highest_log == `MKB_LOG_SRC_SPLIT && split_log_old
  ));

endmodule

bind mkb_cfg_count mkb_cfg_count_sva u_mkb_cfg_count_sva (.*);
