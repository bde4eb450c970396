// =============================================================================
// tqm_sincos.sv : registered cosine and sine lookup
// =============================================================================

module tqm_sincos
  import tqm_car_pkg::*;
  import tqm_sincos_rom_pkg::*;
#(
    parameter bit Magnitude = 1'b0,  // outputs without the quadrant sign
    parameter bit ReadStage = 1'b0   // table reads registered, outputs a cycle later
) (
    input  logic                        clk,
    input  logic        [PhaseIdxW-1:0] index,
    output logic signed [    TrigW-1:0] cos_q,
    output logic signed [    TrigW-1:0] sin_q
);

  localparam int unsigned Quarter = 1 << SinIdxW;

  typedef logic [SinAmpW-1:0] table_t[Quarter];

  // The cosine quarter is its own table, so that no subtraction comes before
  // the read of the falling half.
  function automatic table_t cosine_table();
    for (int k = 0; k < Quarter; k++) begin
      cosine_table[k] = SinRom[Quarter-k];
    end
  endfunction

  localparam table_t CosRom = cosine_table();

  logic        [        1:0] quadrant;
  logic        [SinIdxW-1:0] offset;
  logic signed [  TrigW-1:0] rising;
  logic signed [  TrigW-1:0] falling;
  logic        [        1:0] fold_quadrant;
  logic signed [  TrigW-1:0] fold_rising;
  logic signed [  TrigW-1:0] fold_falling;
  logic signed [  TrigW-1:0] cos_d;
  logic signed [  TrigW-1:0] sin_d;

  assign quadrant = index[PhaseIdxW-1-:2];
  assign offset   = index[SinIdxW-1:0];

  // Table reads
  assign rising   = TrigW'(SinRom[{1'b0, offset}]);
  assign falling  = TrigW'(CosRom[offset]);

  if (ReadStage) begin : g_read_stage
    always_ff @(posedge clk) begin
      fold_quadrant <= quadrant;
      fold_rising   <= rising;
      fold_falling  <= falling;
    end
  end else begin : g_read_direct
    assign fold_quadrant = quadrant;
    assign fold_rising   = rising;
    assign fold_falling  = falling;
  end

  // Quadrant fold
  always_comb begin
    if (Magnitude) begin
      cos_d = fold_quadrant[0] ? fold_rising : fold_falling;
      sin_d = fold_quadrant[0] ? fold_falling : fold_rising;
    end else begin
      unique case (fold_quadrant)
        2'd0: begin
          cos_d = fold_falling;
          sin_d = fold_rising;
        end
        2'd1: begin
          cos_d = -fold_rising;
          sin_d = fold_falling;
        end
        2'd2: begin
          cos_d = -fold_falling;
          sin_d = -fold_rising;
        end
        2'd3: begin
          cos_d = fold_rising;
          sin_d = -fold_falling;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    cos_q <= cos_d;
    sin_q <= sin_d;
  end

endmodule
