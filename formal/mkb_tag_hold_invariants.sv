  // Emitter hold-flag invariant

  // The copies differ in the hold flag only while no answer without tags waits
  always @(*) begin
    assert (u_gold.\u_emit.em_hold_reg  == u_gate.\u_emit.em_hold_reg  || !u_gold.\u_emit.notag_valid_reg );
  end
