// Markab-NTB tracker entry step

module mkb_tag_entry (
    input  wire [3:0] state,
    input  wire       pick_hit,
    input  wire       abort_hit,
    input  wire       ingress_down,
    input  wire       dep_hit,
    input  wire       dep_live,
    input  wire       npdrop_hit,
    input  wire       free_hit,
    input  wire       visit_hit,
    input  wire       flush,
    input  wire       visit_expired,
    input  wire       visit_over,
    input  wire       flushing,
    output reg  [3:0] state_next,
    output reg        flush_set,
    output reg        flush_clear,
    output reg        forced,
    output reg        timed
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_RESERVED = 4'd1;
  localparam [3:0] ST_PENDING = 4'd2;
  localparam [3:0] ST_COMPLETE = 4'd3;
  localparam [3:0] ST_FAILED = 4'd4;
  localparam [3:0] ST_ORPHAN = 4'd5;
  localparam [3:0] ST_CANCELLED = 4'd6;
  localparam [3:0] ST_FAILED_QUAR = 4'd7;
  localparam [3:0] ST_ANSWERED = 4'd8;
  localparam [3:0] ST_ANSWERED_QUAR = 4'd9;
  localparam [3:0] ST_QUARANTINED = 4'd10;
  localparam [3:0] ST_FAIL_CANCEL = 4'd11;
  localparam [3:0] ST_ANSWER_CANCEL = 4'd12;
  localparam [3:0] ST_CANCEL_QUAR = 4'd13;

  reg  [3:0] st;
  reg        dropped;

  // The state arrives with the completion lanes already applied. The flushed
  // flag is left to the caller, which sees flush_clear before flush_set.
  always @(*) begin
    st = state;
    flush_set = 1'b0;
    flush_clear = 1'b0;
    forced = 1'b0;
    timed = 1'b0;
    dropped = 1'b0;

    // Take emitter picks ahead of the walker, which can meet a drop pick on
    // the same entry after an originator link-down
    if (pick_hit) begin
      case (st)
        ST_COMPLETE, ST_FAILED: st = ST_ANSWERED;
        ST_FAILED_QUAR: st = ST_ANSWERED_QUAR;
        ST_FAIL_CANCEL: st = ST_ANSWER_CANCEL;
        default: st = st;
      endcase
    end

    // Turn over an aborted chain
    if (abort_hit) begin
      case (st)
        ST_RESERVED: st = ST_CANCELLED;
        ST_PENDING: st = ST_ORPHAN;
        ST_COMPLETE, ST_FAILED: st = ST_IDLE;
        ST_FAILED_QUAR: st = ST_QUARANTINED;
        ST_FAIL_CANCEL: st = ST_CANCEL_QUAR;
        default: st = st;
      endcase
    end

    // Abandon the chains of a downed originator
    if (ingress_down) begin
      if (st == ST_RESERVED) st = ST_CANCELLED;
      else if (st == ST_PENDING) st = ST_ORPHAN;
    end

    // Apply departures and drops. A departure while the egress side is usable
    // may be answered, so the entry keeps its quarantine even when a flush
    // pass is still running.
    if (dep_hit && dep_live) flush_clear = 1'b1;
    if (dep_hit) begin
      case (st)
        ST_RESERVED: st = ST_PENDING;
        ST_CANCELLED: st = ST_ORPHAN;
        ST_FAIL_CANCEL: st = ST_FAILED_QUAR;
        ST_ANSWER_CANCEL: st = ST_ANSWERED_QUAR;
        ST_CANCEL_QUAR: st = ST_QUARANTINED;
        default: st = st;
      endcase
    end
    // A reserved entry is dropped by the egress flush at a link-down or at the
    // queue head of an egress side that is not usable, both of which can come
    // before the sweep reaches the entry
    if (npdrop_hit) begin
      case (st)
        ST_RESERVED: begin
          st = ST_FAILED;
          dropped = 1'b1;
        end
        ST_CANCELLED, ST_CANCEL_QUAR: st = ST_IDLE;
        ST_FAIL_CANCEL: st = ST_FAILED;
        ST_ANSWER_CANCEL: st = ST_ANSWERED;
        default: st = st;
      endcase
    end

    // Apply slot frees
    if (free_hit) begin
      case (st)
        ST_ANSWERED: st = ST_IDLE;
        ST_ANSWERED_QUAR: st = ST_QUARANTINED;
        ST_ANSWER_CANCEL: st = ST_CANCEL_QUAR;
        default: st = st;
      endcase
    end

    // Flush the entry or time out the swept one. No completion can follow the
    // link reset, so the flush frees a sent entry without its quarantine.
    if (flush) begin
      case (st)
        ST_RESERVED: begin
          st = ST_FAIL_CANCEL;
          forced = 1'b1;
        end
        ST_PENDING: begin
          st = ST_FAILED;
          forced = 1'b1;
        end
        ST_ORPHAN, ST_QUARANTINED: st = ST_IDLE;
        default: st = st;
      endcase
      if (forced || (st != ST_IDLE && st != ST_COMPLETE && st != ST_FAILED && st != ST_ANSWERED))
      begin
        flush_set = 1'b1;
      end
    end else if (visit_hit) begin
      case (st)
        ST_RESERVED: begin
          st = visit_expired ? ST_FAIL_CANCEL : st;
          timed = visit_expired;
        end
        ST_PENDING: begin
          st = visit_expired ? ST_FAILED_QUAR : st;
          timed = visit_expired;
        end
        ST_ORPHAN: st = visit_expired ? ST_QUARANTINED : st;
        ST_QUARANTINED: st = visit_over ? ST_IDLE : st;
        default: st = st;
      endcase
      forced = timed;
    end
    // A drop outside a flush is a header parity drop. The entry is failed
    // and never quarantined, and it must not hold flush_busy.
    if (dropped) begin
      forced = 1'b1;
      flush_set = flush_set || flushing;
    end

    state_next = st;
  end

endmodule
