// =============================================================================
// cbr_bist_search.sv : margin edge search, interpolation and results
// =============================================================================

module cbr_bist_search
  import cbr_pkg::*;
#(
    localparam int unsigned QUOTIENT_W  = FRAC_W + 1,
    localparam int unsigned NUMERATOR_W = 2 * FRAC_W + 1,
    localparam int unsigned PASS_W      = $clog2(SIDE_PASSES_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    // scan control
    input logic    start,
    input logic    cancel,
    input logic    nominal_load,
    input ref_t    nominal,
    input margin_t limit_program,
    input margin_t limit_erase,

    // counts of a finished pass
    input logic        result_valid,
    input logic        result_golden,
    input fail_count_t result_program,
    input fail_count_t result_erase,

    // next step: a pass at next_code, or the end of the search
    output logic              next_valid,
    output logic              next_pass,
    output ref_t              next_code,
    output logic [PASS_W-1:0] side_passes,

    // divider in the statistics unit
    output logic                          div_start,
    output logic        [NUMERATOR_W-1:0] div_numerator,
    output fail_count_t                   div_denominator,
    input  logic                          div_done,
    input  logic        [ QUOTIENT_W-1:0] div_quotient,

    // results
    output logic    [SCAN_EDGES-1:0] edge_found,
    output logic    [SCAN_EDGES-1:0] edge_at_nominal,
    output edge_t   [SCAN_EDGES-1:0] edge_position,
    output margin_t [SCAN_EDGES-1:0] edge_margin,
    output logic                     weak_sector
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // Codes run from -1 to 256 so that the virtual bracket ends fit.
  localparam int unsigned CODE_S_W = REF_W + 2;
  localparam int unsigned WIDE_W = EDGE_W + 2;
  localparam int unsigned EDGE_IDX_W = $clog2(SCAN_EDGES);
  localparam int unsigned SIDE_EDGES = 2;
  localparam logic signed [CODE_S_W-1:0] CODE_ABOVE = CODE_S_W'(1 << REF_W);
  localparam logic signed [CODE_S_W-1:0] CODE_BELOW = -CODE_S_W'(1);
  localparam logic signed [WIDE_W-1:0] EDGE_MAX = WIDE_W'((1 << EDGE_W) - 1);
  localparam fail_count_t CRITERION_LOW = FAIL_W'(1);
  localparam fail_count_t CRITERION_HIGH = FAIL_W'(16);

  typedef logic signed [CODE_S_W-1:0] code_s_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [2:0] {
    S_IDLE    = 3'd0,
    S_WAIT    = 3'd1,
    S_MEASURE = 3'd2,
    S_CHOOSE  = 3'd3,
    S_EDGE    = 3'd4,
    S_DIVIDE  = 3'd5,
    S_MARGIN  = 3'd6,
    S_FINISH  = 3'd7
  } state_e;

  typedef enum logic {
    SIDE_PROGRAM = 1'b0,
    SIDE_ERASE   = 1'b1
  } side_e;

  function automatic fail_count_t criterion(input int unsigned index);
    return (index % SIDE_EDGES == 0) ? CRITERION_LOW : CRITERION_HIGH;
  endfunction

  // ---------------------------------------------------------------------------
  // Brackets
  // ---------------------------------------------------------------------------
  // The pass end has a count below K and the fail end a count of at least K.
  state_e                                        state;
  side_e                                         side;
  code_s_t                                       nominal_s;
  margin_t                                       limit_program_q;
  margin_t                                       limit_erase_q;

  code_s_t     [SCAN_EDGES-1:0]                  pass_code;
  code_s_t     [SCAN_EDGES-1:0]                  fail_code;
  fail_count_t [SCAN_EDGES-1:0]                  pass_count;
  fail_count_t [SCAN_EDGES-1:0]                  fail_count;
  logic        [SCAN_EDGES-1:0]                  at_nominal;

  logic        [SIDE_EDGES-1:0]                  open_q;
  code_s_t     [SIDE_EDGES-1:0]                  width_q;
  code_s_t     [SIDE_EDGES-1:0]                  midpoint_q;
  code_s_t                                       code_q;
  code_s_t     [SIDE_EDGES-1:0]                  side_width;
  logic        [SIDE_EDGES-1:0]                  closer_fail;
  logic        [SIDE_EDGES-1:0]                  closer_pass;
  fail_count_t                                   side_count;
  fail_count_t [SCAN_EDGES-1:0]                  golden_count;

  logic        [SCAN_EDGES-1:0]                  closed;
  logic        [SCAN_EDGES-1:0]                  reached;
  logic        [SCAN_EDGES-1:0]                  bracketed;
  logic        [SCAN_EDGES-1:0][NUMERATOR_W-1:0] numerator;
  fail_count_t [SCAN_EDGES-1:0]                  denominator;

  logic        [EDGE_IDX_W-1:0]                  edge_index;
  logic                                          edge_side;
  wide_t                                         edge_base;
  wide_t                                         edge_raw;
  edge_t                                         edge_clamped;
  margin_t                                       position_margin;
  margin_t                                       nominal_margin;
  margin_t                                       margin_now;
  margin_t                                       limit_now;

  function automatic int unsigned edge_of(input side_e edge_side_of, input int unsigned k);
    return (edge_side_of == SIDE_ERASE) ? SIDE_EDGES + k : k;
  endfunction

  function automatic code_s_t magnitude(input code_s_t value);
    return (value < 0) ? -value : value;
  endfunction

  assign side_count = (side == SIDE_ERASE) ? result_erase : result_program;

  always_comb begin
    for (int e = 0; e < SCAN_EDGES; e++) begin
      golden_count[e] = (e < SIDE_EDGES) ? result_program : result_erase;
    end
  end

  // A bracket end moves only toward the other end.
  always_comb begin
    for (int unsigned k = 0; k < SIDE_EDGES; k++) begin
      side_width[k] = magnitude(fail_code[edge_of(side, k)] - pass_code[edge_of(side, k)]);
      if (side == SIDE_PROGRAM) begin
        closer_fail[k] = code_q < fail_code[edge_of(side, k)];
        closer_pass[k] = code_q > pass_code[edge_of(side, k)];
      end else begin
        closer_fail[k] = code_q > fail_code[edge_of(side, k)];
        closer_pass[k] = code_q < pass_code[edge_of(side, k)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edge under interpolation
  // ---------------------------------------------------------------------------
  // The bracket tests of all four edges are registered when the search ends,
  // because the edge_index mux, the width subtract and the divider load enable
  // in one cycle left about 100 ps at the slow corner.
  always_comb begin
    for (int e = 0; e < SCAN_EDGES; e++) begin
      closed[e]      = magnitude(fail_code[e] - pass_code[e]) <= code_s_t'(1);
      reached[e]     = fail_code[e] != ((e < SIDE_EDGES) ? CODE_ABOVE : CODE_BELOW);
      numerator[e]   = NUMERATOR_W'((criterion(32'(e)) - pass_count[e]) << FRAC_W);
      denominator[e] = fail_count[e] - pass_count[e];
    end
  end

  assign edge_side = edge_index[EDGE_IDX_W-1];

  // Positions and 16 * nominal both fit the signed margin width.
  assign position_margin = margin_t'({1'b0, edge_position[edge_index]});
  assign nominal_margin = margin_t'({1'b0, nominal_s[REF_W-1:0], FRAC_W'(0)});
  assign margin_now = edge_side ? (nominal_margin - position_margin) :
      (position_margin - nominal_margin);
  assign limit_now = edge_side ? limit_erase_q : limit_program_q;

  // A noisy scan can leave the bracket reversed, which can push the position
  // past either end of the code range, so it is clamped.
  assign edge_raw = edge_side ? (edge_base - wide_t'(div_quotient)) :
      (edge_base + wide_t'(div_quotient));
  assign edge_clamped = (edge_raw < 0) ? '0 : (edge_raw > EDGE_MAX) ? '1 : edge_raw[EDGE_W-1:0];

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= S_IDLE;
      side            <= SIDE_PROGRAM;
      nominal_s       <= '0;
      limit_program_q <= '0;
      limit_erase_q   <= '0;
      pass_code       <= '0;
      fail_code       <= '0;
      pass_count      <= '0;
      fail_count      <= '0;
      at_nominal      <= '0;
      open_q          <= '0;
      width_q         <= '0;
      midpoint_q      <= '0;
      code_q          <= '0;
      side_passes     <= '0;
      next_valid      <= 1'b0;
      next_pass       <= 1'b0;
      div_start       <= 1'b0;
      div_numerator   <= '0;
      div_denominator <= '0;
      edge_base       <= '0;
      bracketed       <= '0;
      edge_index      <= '0;
      edge_found      <= '0;
      edge_at_nominal <= '0;
      edge_position   <= '0;
      edge_margin     <= '0;
      weak_sector     <= 1'b0;
    end else begin
      next_valid <= 1'b0;
      div_start  <= 1'b0;

      if (nominal_load) nominal_s <= code_s_t'({1'b0, nominal});

      if (start) begin
        limit_program_q <= limit_program;
        limit_erase_q   <= limit_erase;
        side            <= SIDE_PROGRAM;
        side_passes     <= '0;
        edge_found      <= '0;
        edge_at_nominal <= '0;
        edge_position   <= '0;
        edge_margin     <= '0;
        weak_sector     <= 1'b0;
        state           <= S_WAIT;
      end else if (cancel) begin
        state <= S_IDLE;
      end else begin
        unique case (state)

          S_IDLE: ;

          // counts of the pass just run
          S_WAIT: begin
            if (result_valid && result_golden) begin
              for (int e = 0; e < SCAN_EDGES; e++) begin
                pass_code[e]  <= nominal_s;
                pass_count[e] <= golden_count[e];
                fail_code[e]  <= (e < SIDE_EDGES) ? CODE_ABOVE : CODE_BELOW;
                fail_count[e] <= '0;
                at_nominal[e] <= golden_count[e] >= criterion(32'(e));
              end
              state <= S_MEASURE;
            end else if (result_valid) begin
              for (int unsigned k = 0; k < SIDE_EDGES; k++) begin
                if (!at_nominal[edge_of(side, k)]) begin
                  if (side_count >= criterion(k)) begin
                    if (closer_fail[k]) begin
                      fail_code[edge_of(side, k)]  <= code_q;
                      fail_count[edge_of(side, k)] <= side_count;
                    end
                  end else if (closer_pass[k]) begin
                    pass_code[edge_of(side, k)]  <= code_q;
                    pass_count[edge_of(side, k)] <= side_count;
                  end
                end
              end
              side_passes <= side_passes + 1'b1;
              state       <= S_MEASURE;
            end
          end

          // widths and midpoints of the two brackets of the side
          S_MEASURE: begin
            for (int unsigned k = 0; k < SIDE_EDGES; k++) begin
              width_q[k]    <= side_width[k];
              open_q[k]     <= !at_nominal[edge_of(side, k)] && (side_width[k] > code_s_t'(1));
              midpoint_q[k] <= (fail_code[edge_of(side, k)] + pass_code[edge_of(side, k)]) >>> 1;
            end
            state <= S_CHOOSE;
          end

          // widest open bracket, K = 1 on a tie
          S_CHOOSE: begin
            if (open_q == '0 || side_passes == PASS_W'(SIDE_PASSES_MAX)) begin
              if (side == SIDE_PROGRAM) begin
                side        <= SIDE_ERASE;
                side_passes <= '0;
                state       <= S_MEASURE;
              end else begin
                bracketed  <= closed & reached;
                edge_index <= '0;
                state      <= S_EDGE;
              end
            end else begin
              if (open_q[0] && (!open_q[1] || width_q[0] >= width_q[1])) begin
                code_q <= midpoint_q[0];
              end else begin
                code_q <= midpoint_q[1];
              end
              next_valid <= 1'b1;
              next_pass  <= 1'b1;
              state      <= S_WAIT;
            end
          end

          // one edge: at nominal, not found, or interpolated
          S_EDGE: begin
            if (at_nominal[edge_index]) begin
              edge_found[edge_index]      <= 1'b1;
              edge_at_nominal[edge_index] <= 1'b1;
              edge_position[edge_index]   <= {nominal_s[REF_W-1:0], FRAC_W'(0)};
              state                       <= S_MARGIN;
            end else if (bracketed[edge_index]) begin
              div_start       <= 1'b1;
              div_numerator   <= numerator[edge_index];
              div_denominator <= denominator[edge_index];
              edge_base       <= wide_t'(pass_code[edge_index]) <<< FRAC_W;
              state           <= S_DIVIDE;
            end else begin
              state <= S_MARGIN;
            end
          end

          S_DIVIDE: begin
            if (div_done) begin
              edge_found[edge_index]    <= 1'b1;
              edge_position[edge_index] <= edge_clamped;
              state                     <= S_MARGIN;
            end
          end

          // margin and weak test of a found edge
          S_MARGIN: begin
            if (edge_found[edge_index]) begin
              edge_margin[edge_index] <= margin_now;
              if (margin_now < limit_now) weak_sector <= 1'b1;
            end
            if (edge_index == EDGE_IDX_W'(SCAN_EDGES - 1)) begin
              state <= S_FINISH;
            end else begin
              edge_index <= edge_index + 1'b1;
              state      <= S_EDGE;
            end
          end

          S_FINISH: begin
            next_valid <= 1'b1;
            next_pass  <= 1'b0;
            state      <= S_IDLE;
          end

          default: state <= S_IDLE;
        endcase
      end
    end
  end

  assign next_code = code_q[REF_W-1:0];

endmodule
