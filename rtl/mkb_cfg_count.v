// Event counters and error log of one side

`include "mkb_defs.vh"

module mkb_cfg_count (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [     `MKB_EVT_SRC*`MKB_EVT_N-1:0] s_evt,
    input  wire                                    s_old_write,
    input  wire [                `MKB_LOG_SRC-1:0] s_log_valid,
    input  wire [`MKB_LOG_SRC*`MKB_LOG_CODE_W-1:0] s_log_code,
    input  wire [     `MKB_LOG_SRC*`MKB_HDR_W-1:0] s_log_hdr,
    input  wire                                    s_acc_valid,
    input  wire                                    s_acc_write,
    input  wire [                             5:0] s_acc_addr,
    input  wire                                    s_acc_bit31,
    output reg  [                            31:0] m_rd_data,
    output reg                                     m_rd_error,
    output wire [                  `MKB_EVT_N-1:0] m_evt_any,
    output wire [                  `MKB_REJ_N-1:0] m_reject,
    output wire                                    m_log_valid,
    output wire [             `MKB_LOG_CODE_W-1:0] m_log_code,
    output wire [                  `MKB_HDR_W-1:0] m_log_hdr,
    output wire                                    m_log_old,
    output wire [             `MKB_LOG_CODE_W-1:0] m_log_last_code,
    output wire [                  `MKB_HDR_W-1:0] m_log_last_hdr,
    output wire                                    m_log_last_old
);

  localparam INCREMENT_W = 4;
  localparam [5:0] ADDR_FIRST = 6'h00;
  localparam [5:0] ADDR_LAST = 6'h05;
  localparam [5:0] ADDR_COUNTER = 6'h20;

  // Translation reports UR and CA of non-posted requests only, the other sources those of
  // posted requests
  localparam REQUEST_SOURCE = `MKB_EVT_SRC_XLAT;

  // The splitter reports the errors of posted writes as they leave the posted buffer. Those of a
  // write received before the side's last function reset are counted and logged only, so they
  // reach neither the function's status nor AER. Internal errors keep their usual path.
  localparam POSTED_SOURCE = `MKB_EVT_SRC_SPLIT;
  localparam POSTED_LOG_SOURCE = `MKB_LOG_SRC_SPLIT;
  localparam [`MKB_EVT_N-1:0] ONE_EVENT = 1;
  localparam [`MKB_EVT_N-1:0] OLD_WRITE_EVENTS = (ONE_EVENT << `MKB_EVT_UR) |
      (ONE_EVENT << `MKB_EVT_CA) | (ONE_EVENT << `MKB_EVT_BAR0_DROP) |
      (ONE_EVENT << `MKB_EVT_RX_POISONED);

  integer event_index;
  integer source;

  // Drop the old write's errors from the function's view
  reg [`MKB_EVT_SRC*`MKB_EVT_N-1:0] reported;

  always @(*) begin
    reported = s_evt;
    if (s_old_write) begin
      reported[POSTED_SOURCE*`MKB_EVT_N+:`MKB_EVT_N] =
          s_evt[POSTED_SOURCE*`MKB_EVT_N+:`MKB_EVT_N] & ~OLD_WRITE_EVENTS;
    end
  end

  wire [`MKB_LOG_CODE_W-1:0] posted_log_code =
      s_log_code[POSTED_LOG_SOURCE*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W];
  wire posted_log_old = s_old_write && OLD_WRITE_EVENTS[posted_log_code];

  // Count sources per event and pick the logs of the lowest and highest sources
  reg [`MKB_EVT_N*INCREMENT_W-1:0] increment_next;
  reg [`MKB_EVT_N-1:0] any_next;
  reg [`MKB_REJ_N-1:0] reject_next;
  reg log_valid_next;
  reg [`MKB_LOG_CODE_W-1:0] log_code_next;
  reg [`MKB_HDR_W-1:0] log_hdr_next;
  reg [`MKB_LOG_CODE_W-1:0] log_last_code_next;
  reg [`MKB_HDR_W-1:0] log_last_hdr_next;
  reg log_old_next;
  reg log_last_old_next;

  always @(*) begin
    increment_next = {(`MKB_EVT_N * INCREMENT_W) {1'b0}};
    any_next = {`MKB_EVT_N{1'b0}};
    for (event_index = 0; event_index < `MKB_EVT_N; event_index = event_index + 1) begin
      for (source = 0; source < `MKB_EVT_SRC; source = source + 1) begin
        increment_next[event_index*INCREMENT_W+:INCREMENT_W] =
            increment_next[event_index*INCREMENT_W+:INCREMENT_W] +
            {{(INCREMENT_W - 1) {1'b0}}, s_evt[source*`MKB_EVT_N+event_index]};
        any_next[event_index] = any_next[event_index] | reported[source*`MKB_EVT_N+event_index];
      end
    end

    reject_next = {`MKB_REJ_N{1'b0}};
    for (source = 0; source < `MKB_EVT_SRC; source = source + 1) begin
      if (source == REQUEST_SOURCE) begin
        reject_next[`MKB_REJ_UR_NP] = reported[source*`MKB_EVT_N+`MKB_EVT_UR];
        reject_next[`MKB_REJ_CA_NP] = reported[source*`MKB_EVT_N+`MKB_EVT_CA];
      end else begin
        reject_next[`MKB_REJ_UR_P] = reject_next[`MKB_REJ_UR_P] |
            reported[source*`MKB_EVT_N+`MKB_EVT_UR];
        reject_next[`MKB_REJ_CA_P] = reject_next[`MKB_REJ_CA_P] |
            reported[source*`MKB_EVT_N+`MKB_EVT_CA];
      end
    end

    log_valid_next = 1'b0;
    log_code_next  = {`MKB_LOG_CODE_W{1'b0}};
    log_hdr_next   = {`MKB_HDR_W{1'b0}};
    log_old_next   = 1'b0;
    for (source = `MKB_LOG_SRC - 1; source >= 0; source = source - 1) begin
      if (s_log_valid[source]) begin
        log_valid_next = 1'b1;
        log_code_next  = s_log_code[source*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W];
        log_hdr_next   = s_log_hdr[source*`MKB_HDR_W+:`MKB_HDR_W];
        log_old_next   = source == POSTED_LOG_SOURCE && posted_log_old;
      end
    end

    log_last_code_next = log_code_next;
    log_last_hdr_next  = log_hdr_next;
    log_last_old_next  = log_old_next;
    for (source = 0; source < `MKB_LOG_SRC; source = source + 1) begin
      if (s_log_valid[source]) begin
        log_last_code_next = s_log_code[source*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W];
        log_last_hdr_next  = s_log_hdr[source*`MKB_HDR_W+:`MKB_HDR_W];
        log_last_old_next  = source == POSTED_LOG_SOURCE && posted_log_old;
      end
    end
  end

  reg [`MKB_EVT_N*INCREMENT_W-1:0] increment_reg;
  reg [`MKB_EVT_N-1:0] any_reg;
  reg [`MKB_REJ_N-1:0] reject_reg;
  reg log_valid_reg;
  reg [`MKB_LOG_CODE_W-1:0] log_code_reg;
  reg [`MKB_HDR_W-1:0] log_hdr_reg;
  reg [`MKB_LOG_CODE_W-1:0] log_last_code_reg;
  reg [`MKB_HDR_W-1:0] log_last_hdr_reg;
  reg log_old_reg;
  reg log_last_old_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      increment_reg <= {(`MKB_EVT_N * INCREMENT_W) {1'b0}};
      any_reg <= {`MKB_EVT_N{1'b0}};
      reject_reg <= {`MKB_REJ_N{1'b0}};
      log_valid_reg <= 1'b0;
      log_old_reg <= 1'b0;
      log_last_old_reg <= 1'b0;
    end else begin
      increment_reg <= increment_next;
      any_reg <= any_next;
      reject_reg <= reject_next;
      log_valid_reg <= log_valid_next;
      log_old_reg <= log_old_next;
      log_last_old_reg <= log_last_old_next;
    end
    log_code_reg <= log_code_next;
    log_hdr_reg <= log_hdr_next;
    log_last_code_reg <= log_last_code_next;
    log_last_hdr_reg <= log_last_hdr_next;
  end

  assign m_evt_any = any_reg;
  assign m_reject = reject_reg;
  assign m_log_valid = log_valid_reg;
  assign m_log_code = log_code_reg;
  assign m_log_hdr = log_hdr_reg;
  assign m_log_old = log_old_reg;
  assign m_log_last_code = log_last_code_reg;
  assign m_log_last_hdr = log_last_hdr_reg;
  assign m_log_last_old = log_last_old_reg;

  // Saturating counters, a clear keeps the increment of its cycle
  wire write = s_acc_valid && s_acc_write;
  reg [`MKB_EVT_N*32-1:0] counter_reg;
  reg [`MKB_EVT_N*32-1:0] counter_next;
  reg [32:0] counter_sum;
  reg [INCREMENT_W-1:0] increment;

  always @(*) begin
    for (event_index = 0; event_index < `MKB_EVT_N; event_index = event_index + 1) begin
      increment   = increment_reg[event_index*INCREMENT_W+:INCREMENT_W];
      counter_sum = {1'b0, counter_reg[event_index*32+:32]} + {29'd0, increment};
      if (write && (s_acc_addr == ADDR_COUNTER + event_index[5:0])) begin
        counter_next[event_index*32+:32] = {28'd0, increment};
      end else if (counter_sum[32]) begin
        counter_next[event_index*32+:32] = 32'hffff_ffff;
      end else begin
        counter_next[event_index*32+:32] = counter_sum[31:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      counter_reg <= {(`MKB_EVT_N * 32) {1'b0}};
    end else begin
      counter_reg <= counter_next;
    end
  end


  // First and last error log
  reg first_valid_reg;
  reg [`MKB_LOG_CODE_W-1:0] first_code_reg;
  reg [`MKB_HDR_W-1:0] first_hdr_reg;
  reg last_valid_reg;
  reg [`MKB_LOG_CODE_W-1:0] last_code_reg;
  reg [`MKB_HDR_W-1:0] last_hdr_reg;

  localparam [`MKB_LOG_CODE_W-1:0] NO_CODE = {`MKB_LOG_CODE_W{1'b0}};
  localparam [`MKB_HDR_W-1:0] NO_HEADER = {`MKB_HDR_W{1'b0}};

  wire clear_log = write && (s_acc_addr == ADDR_FIRST) && s_acc_bit31;
  wire first_open = clear_log || !first_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
      first_code_reg <= {`MKB_LOG_CODE_W{1'b0}};
      first_hdr_reg <= {`MKB_HDR_W{1'b0}};
      last_valid_reg <= 1'b0;
      last_code_reg <= {`MKB_LOG_CODE_W{1'b0}};
      last_hdr_reg <= {`MKB_HDR_W{1'b0}};
    end else begin
      if (clear_log) begin
        first_valid_reg <= 1'b0;
        first_code_reg  <= NO_CODE;
        first_hdr_reg   <= NO_HEADER;
        last_valid_reg  <= 1'b0;
        last_code_reg   <= NO_CODE;
        last_hdr_reg    <= NO_HEADER;
      end
      if (log_valid_reg && first_open) begin
        first_valid_reg <= 1'b1;
        first_code_reg  <= log_code_reg;
        first_hdr_reg   <= log_hdr_reg;
      end

      // Take the highest source for the last log, so that two logs in one cycle are both seen
      if (log_valid_reg) begin
        last_valid_reg <= 1'b1;
        last_code_reg  <= log_last_code_reg;
        last_hdr_reg   <= log_last_hdr_reg;
      end
    end
  end

  // Read data
  always @(posedge clk) begin
    m_rd_error <= 1'b0;
    case (s_acc_addr)
      ADDR_FIRST: m_rd_data <= {first_valid_reg, 27'd0, first_code_reg};
      6'h01: m_rd_data <= first_hdr_reg[31:0];
      6'h02: m_rd_data <= first_hdr_reg[63:32];
      6'h03: m_rd_data <= first_hdr_reg[95:64];
      6'h04: m_rd_data <= first_hdr_reg[127:96];
      ADDR_LAST: m_rd_data <= {last_valid_reg, 27'd0, last_code_reg};
      6'h06: m_rd_data <= last_hdr_reg[31:0];
      6'h07: m_rd_data <= last_hdr_reg[63:32];
      6'h08: m_rd_data <= last_hdr_reg[95:64];
      6'h09: m_rd_data <= last_hdr_reg[127:96];
      default: begin
        if (s_acc_addr[5:4] == 2'b10) begin
          m_rd_data <= counter_reg[s_acc_addr[3:0]*32+:32];
        end else begin
          m_rd_data  <= 32'd0;
          m_rd_error <= 1'b1;
        end
      end
    endcase
  end

endmodule
