// Order of a two-cycle slot stream, placed by the checkers of the slot units
// Slots of streams A and B take turns, bubbles included. CADENCE "every_second"
// asks for a slot in exactly every second enabled cycle, "no_two" for no slots
// in two enabled cycles in a row, and "none" leaves the cadence unchecked.
module gsn_slot_checker #(
    parameter string UNIT    = "gsn_slot",
    parameter string STREAM  = "output",
    parameter string CADENCE = "no_two"
) (
    input  logic clk,
    input  logic rst_n,
    input  logic pipe_en,
    input  logic strobe,
    input  logic slot_b,
    output logic started,
    output logic seen
);

  // Reset seen
  // The unit's reset comes through a register of gsn_top, so after power-up
  // the unit runs one cycle from whatever state it starts in. Nothing is
  // judged until an edge has seen the reset low.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  logic strobe_prev;
  logic slot_b_prev;

  // Enabled-cycle history
  always @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b0;
      strobe_prev <= 1'b0;
      seen        <= 1'b0;
    end else if (pipe_en) begin
      started     <= 1'b1;
      strobe_prev <= strobe;
      if (strobe) begin
        seen        <= 1'b1;
        slot_b_prev <= slot_b;
      end
    end
  end

  // Streams alternate
  a_alternation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pipe_en && strobe && seen) |-> slot_b != slot_b_prev)
  else $error("%s %m: two %s slots of stream %0d in a row", UNIT, STREAM, slot_b);

  // Strobe cadence
  if (CADENCE == "every_second") begin : g_every_second
    a_cadence :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (pipe_en && started) |-> strobe != strobe_prev)
    else $error("%s %m: %s strobe not in every second enabled cycle", UNIT, STREAM);
  end else if (CADENCE == "no_two") begin : g_no_two
    a_cadence :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (pipe_en && strobe) |-> !strobe_prev)
    else $error("%s %m: %s strobes in two enabled cycles in a row", UNIT, STREAM);
  end

endmodule
