// Function BAR0 registers

`include "mkb_defs.vh"

module mkb_cfg_bar0 #(
    parameter SIDE = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       down,
    input  wire                       peer_usable,
    input  wire                       peer_link_up,
    input  wire                       s_acc_valid,
    input  wire                       s_acc_write,
    input  wire [               11:0] s_acc_addr,
    input  wire [                7:0] s_acc_be,
    input  wire [                1:0] s_acc_source,
    input  wire                       s_acc_qw,
    input  wire [               63:0] s_acc_wdata,
    output wire                       m_deferred,
    output wire                       m_busy,
    output wire                       m_done,
    output wire [               63:0] m_rd_data,
    output wire                       m_tbl_valid,
    input  wire                       m_tbl_ready,
    output wire                       m_tbl_write,
    output wire [`MKB_TBL_ADDR_W-1:0] m_tbl_addr,
    output wire [               63:0] m_tbl_wdata,
    input  wire                       m_tbl_rvalid,
    input  wire [               63:0] m_tbl_rdata,
    output wire [    `MKB_FCFG_W-1:0] m_fcfg
);

  // Register DW pairs
  localparam [10:0] PAIR_STATUS = 11'h000;
  localparam [10:0] PAIR_XLAT2 = 11'h002;
  localparam [10:0] PAIR_XLAT4 = 11'h003;

  // Allow lists sit at DW 0x40 to 0x9f, table entries 0x100 up
  localparam [11:0] ALLOW_FIRST = 12'h040;
  localparam [11:0] ALLOW_END = 12'h0a0;
  localparam [8:0] ALLOW_TO_TABLE = 9'h0c0;
  localparam [31:0] ALLOW_MASK = 32'h8000_ffff;
  localparam [63:0] LUT_MASK = 64'hffff_ffff_ffff_f001;

  // Table engine states
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_READ = 2'd1;
  localparam [1:0] STATE_WAIT = 2'd2;
  localparam [1:0] STATE_WRITE = 2'd3;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] be;
    integer byte_index;
    begin
      merge = old_value;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge[8*byte_index+:8] = be[byte_index] ? new_value[8*byte_index+:8] :
            old_value[8*byte_index+:8];
      end
    end
  endfunction

  // Split the access into its two DW lanes
  wire [10:0] pair = s_acc_addr[11:1];
  wire [ 1:0] lane_active = {s_acc_qw || s_acc_addr[0], s_acc_qw || !s_acc_addr[0]};
  wire [ 3:0] lane0_be = s_acc_be[3:0];
  wire [ 3:0] lane1_be = s_acc_qw ? s_acc_be[7:4] : s_acc_be[3:0];
  wire [31:0] lane0_data = s_acc_wdata[31:0];
  wire [31:0] lane1_data = s_acc_qw ? s_acc_wdata[63:32] : s_acc_wdata[31:0];
  wire        write = s_acc_valid && s_acc_write;

  wire        in_allow = (s_acc_addr >= ALLOW_FIRST) && (s_acc_addr < ALLOW_END);
  wire        in_lut = (s_acc_addr[11:9] == 3'b001);
  wire        lut_commit = in_lut && lane_active[1];

  assign m_deferred = s_acc_valid && (in_allow || (in_lut && (!s_acc_write || lut_commit)));

  // Access sources as numbered by the register arbiter
  localparam [1:0] SOURCE_APB_B = 2'd1;

  // Writers that keep a LO shadow
  localparam WRITER_N = 3;
  localparam [1:0] WRITER_HOST = 2'd2;

  // Registers a shadow can belong to
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_LUT = 2'd1;
  localparam [1:0] KIND_XLAT2 = 2'd2;
  localparam [1:0] KIND_XLAT4 = 2'd3;

  reg [2:0] window_ctrl_reg;
  reg [63:0] xlat2_reg;
  reg [63:0] xlat4_reg;
  reg [9:0] shadow_tag_reg[0:WRITER_N-1];
  reg [31:0] shadow_data_reg[0:WRITER_N-1];
  reg [3:0] shadow_be_reg[0:WRITER_N-1];

  // Name the writer and the 64-bit register of this access
  wire [1:0] writer = s_acc_source[1] ? WRITER_HOST : {1'b0, s_acc_source == SOURCE_APB_B};
  wire [1:0] access_kind = in_lut ? KIND_LUT : (pair == PAIR_XLAT2) ? KIND_XLAT2 :
      (pair == PAIR_XLAT4) ? KIND_XLAT4 : KIND_NONE;
  wire [9:0] access_tag = {access_kind, in_lut ? s_acc_addr[8:1] : 8'd0};
  wire shadowed = write && (access_kind != KIND_NONE);
  wire shadow_match = (shadow_tag_reg[writer] == access_tag);

  // LO bytes that a HI or QW write commits
  wire [31:0] commit_low_data = s_acc_qw ? lane0_data : shadow_data_reg[writer];
  wire [3:0] commit_low_be = s_acc_qw ? lane0_be : (shadow_match ? shadow_be_reg[writer] : 4'd0);

  wire [63:0] xlat2_next = {
    merge(xlat2_reg[63:32], lane1_data, lane1_be),
    merge(xlat2_reg[31:0], commit_low_data, commit_low_be)
  };
  wire [63:0] xlat4_next = {
    merge(xlat4_reg[63:32], lane1_data, lane1_be),
    merge(xlat4_reg[31:0], commit_low_data, commit_low_be)
  };

  // Direct registers
  always @(posedge clk) begin
    if (!rst_n || down) begin
      window_ctrl_reg <= 3'd0;
      xlat2_reg <= 64'd0;
      xlat4_reg <= 64'd0;
    end else if (write) begin
      if (pair == PAIR_STATUS && lane_active[1] && lane1_be[0]) begin
        window_ctrl_reg <= lane1_data[2:0];
      end
      if (pair == PAIR_XLAT2 && lane_active[1]) begin
        xlat2_reg <= xlat2_next;
      end
      if (pair == PAIR_XLAT4 && lane_active[1]) begin
        xlat4_reg <= xlat4_next;
      end
    end
  end

  // LO shadows, one per writer
  integer writer_index;
  wire    shadow_kept = (access_kind == KIND_LUT) && (writer != WRITER_HOST);

  always @(posedge clk) begin
    for (writer_index = 0; writer_index < WRITER_N; writer_index = writer_index + 1) begin
      if (!rst_n) begin
        shadow_tag_reg[writer_index] <= {KIND_NONE, 8'd0};
        shadow_be_reg[writer_index]  <= 4'd0;
      end else if (shadowed && writer_index[1:0] == writer && (!down || shadow_kept)) begin
        if (!lane_active[1]) begin
          shadow_tag_reg[writer_index] <= access_tag;
          shadow_data_reg[writer_index] <= shadow_match ? merge(
              shadow_data_reg[writer_index], lane0_data, lane0_be
          ) : lane0_data;
          shadow_be_reg[writer_index] <= shadow_match ?
              (shadow_be_reg[writer_index] | lane0_be) : lane0_be;
        end else if (s_acc_qw || shadow_match) begin
          shadow_tag_reg[writer_index] <= {KIND_NONE, 8'd0};
          shadow_be_reg[writer_index]  <= 4'd0;
        end
      end else if (down && (writer_index[1:0] == WRITER_HOST ||
                            shadow_tag_reg[writer_index][9:8] != KIND_LUT)) begin
        // A down side drops its host's shadow and the shadows of its translation bases, which
        // reset too. APB shadows of table entries stay, because the table is not reset.
        shadow_tag_reg[writer_index] <= {KIND_NONE, 8'd0};
        shadow_be_reg[writer_index]  <= 4'd0;
      end
    end
  end

  // Direct read per lane
  function [31:0] lane_read;
    input [10:0] pair_index;
    input lane;
    begin
      case ({
        pair_index, lane
      })
        {PAIR_STATUS, 1'b0} : lane_read = {29'd0, peer_link_up, peer_usable, SIDE[0]};
        {PAIR_STATUS, 1'b1} : lane_read = {29'd0, window_ctrl_reg};
        {PAIR_XLAT2, 1'b0} : lane_read = xlat2_reg[31:0];
        {PAIR_XLAT2, 1'b1} : lane_read = xlat2_reg[63:32];
        {PAIR_XLAT4, 1'b0} : lane_read = xlat4_reg[31:0];
        {PAIR_XLAT4, 1'b1} : lane_read = xlat4_reg[63:32];
        default: lane_read = 32'd0;
      endcase
    end
  endfunction

  wire [31:0] read0 = lane_read(pair, 1'b0);
  wire [31:0] read1 = lane_read(pair, 1'b1);
  wire [63:0] direct_read = s_acc_qw ? {read1, read0} : {32'd0, s_acc_addr[0] ? read1 : read0};

  // Table engine
  reg [1:0] state_reg;
  reg job_lut_reg;
  reg job_write_reg;
  reg job_two_lanes_reg;
  reg [7:0] job_be_reg;
  reg [63:0] job_data_reg;
  reg [8:0] table_addr_reg;
  reg job_qw_reg;
  reg job_odd_reg;
  reg lane_reg;
  reg [63:0] table_wdata_reg;
  reg [63:0] result_reg;
  reg done_reg;
  reg [63:0] rd_data_reg;

  wire [3:0] current_be = lane_reg ? job_be_reg[7:4] : job_be_reg[3:0];
  wire [31:0] current_data = lane_reg ? job_data_reg[63:32] : job_data_reg[31:0];
  wire [31:0] allow_read = m_tbl_rdata[31:0] & ALLOW_MASK;
  wire [63:0] lut_read = m_tbl_rdata & LUT_MASK;
  wire start = m_deferred && (state_reg == STATE_IDLE);
  wire [63:0] lut_merged = {
    merge(m_tbl_rdata[63:32], job_data_reg[63:32], job_be_reg[7:4]),
    merge(m_tbl_rdata[31:0], job_data_reg[31:0], job_be_reg[3:0])
  };

  // A table write with every byte known skips the read of the old entry
  wire lut_whole = ({lane1_be, commit_low_be} == 8'hff);
  wire first_lane = !lane_active[0];
  wire [3:0] first_be = first_lane ? lane1_be : lane0_be;
  wire [31:0] first_data = first_lane ? lane1_data : lane0_data;
  wire handshake = m_tbl_valid && m_tbl_ready;
  wire more_lanes = !job_lut_reg && !lane_reg && job_two_lanes_reg;
  wire        finish = ((state_reg == STATE_WRITE) && handshake && !more_lanes) ||
      ((state_reg == STATE_WAIT) && m_tbl_rvalid && !job_write_reg && !more_lanes);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      done_reg  <= 1'b0;
      lane_reg  <= 1'b0;
    end else begin
      done_reg <= finish;
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            lane_reg <= first_lane;
            if (in_lut) begin
              state_reg <= (s_acc_write && lut_whole) ? STATE_WRITE : STATE_READ;
            end else if (s_acc_write && (first_be == 4'hf)) begin
              state_reg <= STATE_WRITE;
            end else begin
              state_reg <= STATE_READ;
            end
          end
        end
        STATE_READ: begin
          if (handshake) begin
            state_reg <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (m_tbl_rvalid) begin
            if (job_write_reg) begin
              state_reg <= STATE_WRITE;
            end else if (more_lanes) begin
              lane_reg  <= 1'b1;
              state_reg <= (job_write_reg && job_be_reg[7:4] == 4'hf) ? STATE_WRITE : STATE_READ;
            end else begin
              state_reg <= STATE_IDLE;
            end
          end
        end
        default: begin
          if (handshake) begin
            if (more_lanes) begin
              lane_reg  <= 1'b1;
              state_reg <= (job_write_reg && job_be_reg[7:4] == 4'hf) ? STATE_WRITE : STATE_READ;
            end else begin
              state_reg <= STATE_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Job details and collected read data
  always @(posedge clk) begin
    if (start) begin
      job_lut_reg <= in_lut;
      job_write_reg <= s_acc_write;
      job_two_lanes_reg <= lane_active[1] && lane_active[0];
      job_be_reg <= in_lut ? {lane1_be, commit_low_be} : {lane1_be, lane0_be};
      job_qw_reg <= s_acc_qw;
      job_odd_reg <= s_acc_addr[0];
      result_reg <= 64'd0;
      table_wdata_reg <= in_lut ? ({lane1_data, commit_low_data} & LUT_MASK) :
          {32'd0, first_data & ALLOW_MASK};
      if (in_lut) begin
        table_addr_reg <= {1'b0, s_acc_addr[8:1]};
        job_data_reg   <= {lane1_data, commit_low_data};
      end else begin
        table_addr_reg <= ({s_acc_addr[8:1], 1'b0} + ALLOW_TO_TABLE) | {8'd0, first_lane};
        job_data_reg   <= {lane1_data, lane0_data};
      end
    end else if (state_reg == STATE_WAIT && m_tbl_rvalid) begin
      if (job_lut_reg && job_write_reg) begin
        job_data_reg <= lut_merged;
        table_wdata_reg <= lut_merged & LUT_MASK;
      end else if (job_lut_reg) begin
        if (job_qw_reg) begin
          result_reg <= lut_read;
        end else begin
          result_reg <= {32'd0, job_odd_reg ? lut_read[63:32] : lut_read[31:0]};
        end
      end else if (job_write_reg) begin
        table_wdata_reg <= {32'd0, merge(m_tbl_rdata[31:0], current_data, current_be) & ALLOW_MASK};
      end else if (job_qw_reg && lane_reg) begin
        result_reg[63:32] <= allow_read;
      end else begin
        result_reg[31:0] <= allow_read;
      end
    end
    if (more_lanes && ((state_reg == STATE_WRITE && handshake) ||
        (state_reg == STATE_WAIT && m_tbl_rvalid && !job_write_reg))) begin
      table_wdata_reg   <= {32'd0, job_data_reg[63:32] & ALLOW_MASK};
      table_addr_reg[0] <= 1'b1;
    end
  end

  // Response data, direct in the next cycle or from the engine
  wire [63:0] result_next = job_lut_reg ?
      (job_qw_reg ? lut_read : {32'd0, job_odd_reg ? lut_read[63:32] : lut_read[31:0]}) :
      ((job_qw_reg && lane_reg) ? {allow_read, result_reg[31:0]} : {result_reg[63:32], allow_read});

  always @(posedge clk) begin
    if (finish) begin
      rd_data_reg <= (state_reg == STATE_WAIT) ? result_next : result_reg;
    end else if (s_acc_valid && !m_deferred) begin
      rd_data_reg <= direct_read;
    end
  end

  assign m_busy = (state_reg != STATE_IDLE);
  assign m_done = done_reg;
  assign m_rd_data = rd_data_reg;

  // Table requests
  // Address and write data are kept in registers of their own, which the
  // second lane of an allow-list pair updates. The pair starts on an even
  // entry, so that lane only sets bit 0 of the address.
  assign m_tbl_valid = (state_reg == STATE_READ) || (state_reg == STATE_WRITE);
  assign m_tbl_write = (state_reg == STATE_WRITE);
  assign m_tbl_addr = table_addr_reg;
  assign m_tbl_wdata = table_wdata_reg;

  // Window part of the function vector
  assign m_fcfg[`MKB_FC_WIN1_EN] = window_ctrl_reg[0];
  assign m_fcfg[`MKB_FC_WIN2_EN] = window_ctrl_reg[1];
  assign m_fcfg[`MKB_FC_WIN4_EN] = window_ctrl_reg[2];
  assign m_fcfg[`MKB_FC_XLAT2] = xlat2_reg;
  assign m_fcfg[`MKB_FC_XLAT4] = xlat4_reg;
  assign m_fcfg[`MKB_FC_TAG10_EN:0] = 29'd0;
  assign m_fcfg[`MKB_FC_BAR0] = 32'd0;
  assign m_fcfg[`MKB_FC_BAR1] = 32'd0;
  assign m_fcfg[`MKB_FC_BAR2] = 64'd0;
  assign m_fcfg[`MKB_FC_BAR4] = 64'd0;
  assign m_fcfg[`MKB_FC_SZ0] = 6'd0;
  assign m_fcfg[`MKB_FC_SZ1] = 6'd0;
  assign m_fcfg[`MKB_FC_SZ2] = 6'd0;
  assign m_fcfg[`MKB_FC_SZ4] = 6'd0;
  assign m_fcfg[`MKB_FC_D3HOT] = 1'b0;
  assign m_fcfg[`MKB_FC_UR_REP:`MKB_FC_MSIX_EN] = 7'd0;

endmodule
