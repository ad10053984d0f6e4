// Path recurrence behind a load filter that enforces the slot cadence
`include "gsn_defs.vh"

module gsn_agg_path_proof #(
    parameter NUM_DISP = 8
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            pipe_en,
    input  wire                            s_load,
    input  wire                            s_valid,
    input  wire                            s_slot_b,
    input  wire                            s_start,
    input  wire [NUM_DISP*`GSN_PATH_W-1:0] s_prev,
    input  wire [         `GSN_PATH_W-1:0] s_p1,
    input  wire [         `GSN_PATH_W-1:0] s_p2e,
    input  wire [NUM_DISP*`GSN_COST_W-1:0] s_cost,
    output wire [NUM_DISP*`GSN_PATH_W-1:0] m_path_a,
    output wire [NUM_DISP*`GSN_PATH_W-1:0] m_path_b
);

  // Cadence filter
  // A load is dropped when the previous enabled cycle loaded, so the unit
  // sees exactly the load sequences the aggregator can give it and every
  // such sequence passes unchanged.
  reg  loaded_reg;
  wire load = s_load && !loaded_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg <= 1'b0;
    end else if (pipe_en) begin
      loaded_reg <= load;
    end
  end

  gsn_agg_path #(
      .NUM_DISP(NUM_DISP)
  ) u_path (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_en (pipe_en),
      .s_load  (load),
      .s_valid (s_valid),
      .s_slot_b(s_slot_b),
      .s_start (s_start),
      .s_prev  (s_prev),
      .s_p1    (s_p1),
      .s_p2e   (s_p2e),
      .s_cost  (s_cost),
      .m_path_a(m_path_a),
      .m_path_b(m_path_b)
  );

endmodule
