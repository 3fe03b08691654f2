// Doorbells, scratchpads and MSI-X

`include "mkb_defs.vh"

module mkb_db #(
    parameter SIDE = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    down,
    input  wire [ `MKB_FCFG_W-1:0] fcfg,
    input  wire                    s_acc_valid,
    input  wire                    s_acc_write,
    input  wire                    s_acc_func,
    input  wire [            11:0] s_acc_addr,
    input  wire [             7:0] s_acc_be,
    input  wire                    s_acc_qw,
    input  wire [            63:0] s_acc_wdata,
    output wire [            63:0] m_acc_rdata,
    input  wire [`MKB_FENCE_W-1:0] peer_posted_cnt,
    input  wire                    peer_event,
    input  wire                    error_event,
    output wire                    m_msi_valid,
    input  wire                    m_msi_ready,
    output wire [            63:0] m_msi_addr,
    output wire [            31:0] m_msi_data,
    output wire                    m_msi_fenced,
    output wire [`MKB_FENCE_W-1:0] m_msi_fence,
    output wire [             4:0] m_msi_vector,
    input  wire                    s_msi_return_valid,
    input  wire [             4:0] s_msi_return_vector,
    input  wire                    s_msi_return_fenced
);

  localparam VECTORS = `MKB_MSIX_N;
  localparam MAP_ENTRIES = VECTORS + 2;
  localparam MAP_PEER = VECTORS;
  localparam MAP_ERROR = VECTORS + 1;

  // Register pairs and pages, in DW addresses
  localparam [10:0] PAIR_DOORBELL = 11'h080;
  localparam [10:0] PAIR_PEER_SET = 11'h081;
  localparam [10:0] PAIR_PBA = 11'h600;
  localparam [7:0] PAGE_SPAD = 8'h14;
  localparam [7:0] PAGE_PEER_SPAD = 8'h15;
  localparam [5:0] PAGE_MAP = 6'h06;
  localparam [4:0] PAGE_TABLE = 5'h10;

  // Table entry words
  localparam [1:0] WORD_ADDR_LOW = 2'd0;
  localparam [1:0] WORD_ADDR_HIGH = 2'd1;
  localparam [1:0] WORD_DATA = 2'd2;
  localparam [1:0] WORD_CONTROL = 2'd3;

  // A fence this far behind the received count is refreshed. It can only get
  // older than half the fence range while a doorbell vector sits masked, and
  // edit would then wait a whole wrap for it.
  localparam [`MKB_FENCE_W-1:0] FENCE_STALE = 16'h4000;

  // Only the interrupt controls and the power state of the function are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fcfg = ^{
    fcfg[`MKB_FCFG_W-1:`MKB_FC_MSIX_MASK+1],
    fcfg[`MKB_FC_D3HOT-1:`MKB_FC_BME+1],
    fcfg[`MKB_FC_BME-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  function [31:0] byte_mask;
    input [3:0] be;
    begin
      byte_mask = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
    end
  endfunction

  // Find the lowest set bit and the bits above it
  function [31:0] lowest;
    input [31:0] candidates;
    begin
      lowest = candidates & (~candidates + 32'd1);
    end
  endfunction

  function [31:0] above_lowest;
    input [31:0] candidates;
    begin
      above_lowest = ~(candidates ^ (candidates - 32'd1));
    end
  endfunction

  // Keep all state in flops, the table is only 32 x 95 bits
  reg [31:0] status_reg;
  reg [31:0] mask_reg;
  reg [31:0] spad_reg[0:15];
  reg [4:0] map_reg[0:MAP_ENTRIES-1];
  reg [29:0] table_low_reg[0:VECTORS-1];
  reg [31:0] table_high_reg[0:VECTORS-1];
  reg [31:0] table_data_reg[0:VECTORS-1];
  reg [VECTORS-1:0] table_mask_reg;
  reg [VECTORS-1:0] pending_reg;
  reg [VECTORS-1:0] doorbell_reg;
  reg [VECTORS-1:0] above_reg;
  reg [`MKB_FENCE_W-1:0] fence_reg;
  reg [31:0] ring_reg;
  reg peer_event_reg;
  reg error_event_reg;
  reg [63:0] rdata_reg;
  reg msi_valid_reg;
  reg [63:0] msi_addr_reg;
  reg [31:0] msi_data_reg;
  reg msi_fenced_reg;
  reg [`MKB_FENCE_W-1:0] msi_fence_reg;
  reg [4:0] msi_vector_reg;

  // Split the access into its two DW lanes
  wire [10:0] pair = s_acc_addr[11:1];
  wire [1:0] lane_active = {s_acc_qw || s_acc_addr[0], s_acc_qw || !s_acc_addr[0]};
  wire [31:0] lane0_data = s_acc_wdata[31:0];
  wire [31:0] lane1_data = s_acc_qw ? s_acc_wdata[63:32] : s_acc_wdata[31:0];
  wire [31:0] lane0_bits = byte_mask(s_acc_be[3:0]);
  wire [31:0] lane1_bits = byte_mask(s_acc_qw ? s_acc_be[7:4] : s_acc_be[3:0]);
  wire own_func = (s_acc_func == SIDE[0]);
  wire write = s_acc_valid && s_acc_write;

  // Decode the regions this instance owns
  wire hit_doorbell = own_func && (pair == PAIR_DOORBELL);
  wire hit_peer_set = !own_func && (pair == PAIR_PEER_SET) && lane_active[0];
  wire hit_spad = own_func ? (pair[10:3] == PAGE_SPAD) : (pair[10:3] == PAGE_PEER_SPAD);
  wire hit_map = own_func && (pair[10:5] == PAGE_MAP);
  wire hit_table = own_func && (pair[10:6] == PAGE_TABLE);
  wire hit_pba = own_func && (pair == PAIR_PBA);

  // Gate vectors by the function's controls
  wire function_open = fcfg[`MKB_FC_MSIX_EN] && !fcfg[`MKB_FC_MSIX_MASK] && fcfg[`MKB_FC_BME] &&
      !fcfg[`MKB_FC_D3HOT];
  wire [VECTORS-1:0] sendable = {VECTORS{function_open}} & ~table_mask_reg;

  // Apply doorbell writes
  wire status_write = write && hit_doorbell && lane_active[0];
  wire mask_write = write && hit_doorbell && lane_active[1];
  wire peer_set_write = write && hit_peer_set;
  wire [31:0] set_bits = peer_set_write ? (lane0_data & lane0_bits) : 32'd0;
  wire [31:0] clear_bits = status_write ? (lane0_data & lane0_bits) : 32'd0;
  wire [31:0] mask_next = mask_write ?
      ((mask_reg & ~lane1_bits) | (lane1_data & lane1_bits)) : mask_reg;

  // Bits that raise a vector: set while unmasked, or unmasked while set. The
  // clear half of a QW write goes first, so a bit cleared and unmasked by one
  // write stays quiet.
  wire [31:0] ring_next = (set_bits & ~mask_reg) |
      (mask_reg & ~mask_next & status_reg & ~clear_bits);

  // Locate the table entry and word of each lane
  wire [4:0] table_entry = pair[5:1];
  wire table_words_high = pair[0];

  // Read one DW lane
  reg [31:0] lane_value[0:1];
  reg [5:0] lane_low;
  reg [1:0] lane_word;
  integer lane, item;

  always @* begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      lane_low = {pair[4:0], lane[0]};
      lane_word = {table_words_high, lane[0]};
      lane_value[lane] = 32'd0;
      if (hit_doorbell) begin
        lane_value[lane] = lane[0] ? mask_reg : status_reg;
      end
      if (hit_spad) begin
        lane_value[lane] = spad_reg[lane_low[3:0]];
      end
      for (item = 0; item < MAP_ENTRIES; item = item + 1) begin
        if (hit_map && (lane_low == item[5:0])) begin
          lane_value[lane] = {27'd0, map_reg[item]};
        end
      end
      if (hit_table) begin
        case (lane_word)
          WORD_ADDR_LOW: lane_value[lane] = {table_low_reg[table_entry], 2'b00};
          WORD_ADDR_HIGH: lane_value[lane] = table_high_reg[table_entry];
          WORD_DATA: lane_value[lane] = table_data_reg[table_entry];
          WORD_CONTROL: lane_value[lane] = {31'd0, table_mask_reg[table_entry]};
        endcase
      end
      if (hit_pba && !lane[0]) begin
        lane_value[lane] = pending_reg & ~sendable;
      end
    end
  end

  // Answer reads in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 64'd0;
    end else if (s_acc_valid && !s_acc_write) begin
      if (s_acc_qw) begin
        rdata_reg <= {lane_value[1], lane_value[0]};
      end else begin
        rdata_reg <= {32'd0, s_acc_addr[0] ? lane_value[1] : lane_value[0]};
      end
    end else begin
      rdata_reg <= 64'd0;
    end
  end

  // Update doorbell, scratchpad and map registers
  integer entry;

  always @(posedge clk) begin
    if (!rst_n || down) begin
      status_reg <= 32'd0;
      mask_reg   <= 32'd0;
      for (entry = 0; entry < 16; entry = entry + 1) begin
        spad_reg[entry] <= 32'd0;
      end
      for (entry = 0; entry < MAP_ENTRIES; entry = entry + 1) begin
        map_reg[entry] <= entry[4:0];
      end
    end else begin
      status_reg <= (status_reg | set_bits) & ~clear_bits;
      mask_reg   <= mask_next;
      for (entry = 0; entry < 16; entry = entry + 1) begin
        if (write && hit_spad && (pair[2:0] == entry[3:1]) && lane_active[entry[0]]) begin
          spad_reg[entry] <= entry[0] ?
              ((spad_reg[entry] & ~lane1_bits) | (lane1_data & lane1_bits)) :
              ((spad_reg[entry] & ~lane0_bits) | (lane0_data & lane0_bits));
        end
      end
      for (entry = 0; entry < MAP_ENTRIES; entry = entry + 1) begin
        if (write && hit_map && (pair[4:0] == entry[5:1]) && lane_active[entry[0]]) begin
          if (entry[0] ? lane1_bits[0] : lane0_bits[0]) begin
            map_reg[entry] <= entry[0] ? lane1_data[4:0] : lane0_data[4:0];
          end
        end
      end
    end
  end

  // Write the MSI-X table
  wire    table_write = write && hit_table;
  integer index;

  always @(posedge clk) begin
    if (!rst_n || down) begin
      for (index = 0; index < VECTORS; index = index + 1) begin
        table_low_reg[index]  <= 30'd0;
        table_high_reg[index] <= 32'd0;
        table_data_reg[index] <= 32'd0;
      end
      table_mask_reg <= {VECTORS{1'b1}};
    end else if (table_write && !table_words_high) begin
      if (lane_active[0]) begin
        table_low_reg[table_entry] <= (table_low_reg[table_entry] & ~lane0_bits[31:2]) |
            (lane0_data[31:2] & lane0_bits[31:2]);
      end
      if (lane_active[1]) begin
        table_high_reg[table_entry] <= (table_high_reg[table_entry] & ~lane1_bits) |
            (lane1_data & lane1_bits);
      end
    end else if (table_write) begin
      if (lane_active[0]) begin
        table_data_reg[table_entry] <= (table_data_reg[table_entry] & ~lane0_bits) |
            (lane0_data & lane0_bits);
      end
      if (lane_active[1] && lane1_bits[0]) begin
        table_mask_reg[table_entry] <= lane1_data[0];
      end
    end
  end

  // Map raised bits and events to vectors
  reg [VECTORS-1:0] raise_doorbell;
  reg [VECTORS-1:0] raise_any;
  integer vector, bit_index;

  always @* begin
    for (vector = 0; vector < VECTORS; vector = vector + 1) begin
      raise_doorbell[vector] = 1'b0;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        if (ring_reg[bit_index] && (map_reg[bit_index] == vector[4:0])) begin
          raise_doorbell[vector] = 1'b1;
        end
      end
      raise_any[vector] = raise_doorbell[vector] ||
          (peer_event_reg && (map_reg[MAP_PEER] == vector[4:0])) ||
          (error_event_reg && (map_reg[MAP_ERROR] == vector[4:0]));
    end
  end

  // Pick the next vector after the last one sent
  wire [VECTORS-1:0] request = pending_reg & sendable;
  wire [VECTORS-1:0] request_above = request & above_reg;
  // Grant only while the editor can take the write, so a vector stays pending,
  // and mergeable with its fence brought up to date, until it really leaves
  wire load = !msi_valid_reg && m_msi_ready;
  wire [VECTORS-1:0] first_above = lowest(request_above);
  wire [VECTORS-1:0] first_any = lowest(request);
  wire wrap = !(|request_above);
  wire [VECTORS-1:0] grant = !load ? {VECTORS{1'b0}} : wrap ? first_any : first_above;
  wire [VECTORS-1:0] above_next = wrap ? above_lowest(request) : above_lowest(request_above);

  // Read the granted table entry
  reg [63:0] grant_addr;
  reg [31:0] grant_data;
  reg grant_fenced;
  reg [4:0] grant_index;
  integer grant_vector;

  always @* begin
    grant_addr   = 64'd0;
    grant_data   = 32'd0;
    grant_fenced = 1'b0;
    grant_index  = 5'd0;
    for (grant_vector = 0; grant_vector < VECTORS; grant_vector = grant_vector + 1) begin
      if (grant[grant_vector]) begin
        grant_addr = grant_addr |
            {table_high_reg[grant_vector], table_low_reg[grant_vector], 2'b00};
        grant_data = grant_data | table_data_reg[grant_vector];
        grant_fenced = grant_fenced | doorbell_reg[grant_vector];
        grant_index = grant_index | grant_vector[4:0];
      end
    end
  end

  // Take back a write that the posted queue discarded while the side was not usable. It
  // counts as a raise of its vector, fenced again if it was fenced.
  wire [VECTORS-1:0] returned = s_msi_return_valid ?
      ({{(VECTORS - 1) {1'b0}}, 1'b1} << s_msi_return_vector) : {VECTORS{1'b0}};
  wire [VECTORS-1:0] returned_doorbell = s_msi_return_fenced ? returned : {VECTORS{1'b0}};

  // Track raised vectors until their write leaves. A raise in the cycle the
  // vector is granted keeps it pending, so the event is never merged into a
  // write that was already on its way.
  always @(posedge clk) begin
    if (!rst_n || down) begin
      ring_reg        <= 32'd0;
      peer_event_reg  <= 1'b0;
      error_event_reg <= 1'b0;
      pending_reg     <= {VECTORS{1'b0}};
      doorbell_reg    <= {VECTORS{1'b0}};
      above_reg       <= {VECTORS{1'b0}};
    end else begin
      ring_reg        <= ring_next;
      peer_event_reg  <= peer_event;
      error_event_reg <= error_event;
      if (fcfg[`MKB_FC_MSIX_EN]) begin
        pending_reg  <= (pending_reg & ~grant) | raise_any | returned;
        doorbell_reg <= (doorbell_reg & ~grant) | raise_doorbell | returned_doorbell;
      end else begin
        pending_reg  <= pending_reg & ~grant;
        doorbell_reg <= doorbell_reg & ~grant;
      end
      if (|grant) begin
        above_reg <= above_next;
      end
    end
  end

  // Sample the count at every DB_PEER_SET write. The register needs no reset
  // because no fenced write can be raised before the first such write.
  wire [`MKB_FENCE_W-1:0] fence_age = peer_posted_cnt - fence_reg;

  always @(posedge clk) begin
    if (peer_set_write || (fence_age >= FENCE_STALE)) begin
      fence_reg <= peer_posted_cnt;
    end
  end

  // Hold the MSI-X write until it is taken
  always @(posedge clk) begin
    if (!rst_n || down) begin
      msi_valid_reg <= 1'b0;
    end else if (|grant) begin
      msi_valid_reg <= 1'b1;
    end else if (m_msi_ready) begin
      msi_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (|grant) begin
      msi_addr_reg   <= grant_addr;
      msi_data_reg   <= grant_data;
      msi_fenced_reg <= grant_fenced;
      msi_fence_reg  <= fence_reg;
      msi_vector_reg <= grant_index;
    end
  end

  assign m_acc_rdata  = rdata_reg;
  assign m_msi_valid  = msi_valid_reg;
  assign m_msi_addr   = msi_addr_reg;
  assign m_msi_data   = msi_data_reg;
  assign m_msi_fenced = msi_fenced_reg;
  assign m_msi_fence  = msi_fence_reg;
  assign m_msi_vector = msi_vector_reg;

endmodule
