// =============================================================================
// kz_bira_find.sv : failing bit positions of one read
// =============================================================================

module kz_bira_find
  import kz_pkg::*;
#(
    parameter  int unsigned WIDTH     = 72,
    parameter  int unsigned COLS      = 2,
    localparam int unsigned BIT_W     = $clog2(WIDTH),
    localparam int unsigned COL_SLOTS = (COLS > 0) ? COLS : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Read at the compare stage (S8)
    input logic             take_i,
    input logic [WIDTH-1:0] search_i,

    // Its lowest failing bits, one cycle later (S9)
    output logic [COL_SLOTS-1:0][BIT_W-1:0] found_o,
    output logic [COL_SLOTS-1:0]            found_valid_o
);

  `include "kz_assert.svh"

  // verilog_format: off  Verible does not align localparam values
  localparam int unsigned GROUP_W     = 8;
  localparam int unsigned GROUPS      = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUP_W);
  // verilog_format: on

  `KZ_ASSERT_INIT(a_cols, COLS <= KZ_SPARE_MAX)

  // Positions matter only in a read with at most Cs failing bits. Up to two
  // spare columns the lowest and the highest failing bit give them all, which
  // a priority encoder finds within the first stage.
  if (COLS <= 2) begin : g_ends
    logic [    BIT_W-1:0]            lowest;
    logic [    BIT_W-1:0]            highest;
    logic [COL_SLOTS-1:0][BIT_W-1:0] ends_q;
    logic [COL_SLOTS-1:0]            ends_valid_q;

    always_comb begin
      lowest  = '0;
      highest = '0;
      for (int b = int'(WIDTH) - 1; b >= 0; b--) begin
        if (search_i[b]) begin
          lowest = BIT_W'(b);
        end
      end
      for (int unsigned b = 0; b < WIDTH; b++) begin
        if (search_i[b]) begin
          highest = BIT_W'(b);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ends_q       <= '0;
        ends_valid_q <= '0;
      end else if (take_i) begin
        ends_q[0]       <= lowest;
        ends_valid_q[0] <= search_i != '0;
        if (COLS == 2) begin
          ends_q[COL_SLOTS-1]       <= highest;
          ends_valid_q[COL_SLOTS-1] <= (search_i != '0) && (lowest != highest);
        end
      end
    end

    assign found_o       = ends_q;
    assign found_valid_o = ends_valid_q;

  end else begin : g_groups
    // A single pass over up to 72 bits for the lowest failing bits misses the
    // clock by far, so each group of 8 bits finds its own lowest bits here
    // and the groups are merged in the next stage.
    logic [GROUPS*GROUP_W-1:0]                                 search_wide;
    logic [        GROUPS-1:0][          2:0]                  group_count;
    logic [        GROUPS-1:0][COL_SLOTS-1:0][GROUP_IDX_W-1:0] group_low;
    logic [        GROUPS-1:0][          2:0]                  count_q;
    logic [        GROUPS-1:0][COL_SLOTS-1:0][GROUP_IDX_W-1:0] low_q;
    logic [        GROUPS-1:0][          2:0]                  group_base;
    logic [               2:0]                                 total;

    assign search_wide = (GROUPS * GROUP_W)'(search_i);

    always_comb begin
      group_count = '0;
      group_low   = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        for (int unsigned b = 0; b < GROUP_W; b++) begin
          if (search_wide[g*GROUP_W+b] && group_count[g] != 3'(COLS)) begin
            for (int unsigned k = 0; k < COL_SLOTS; k++) begin
              if (3'(k) == group_count[g]) begin
                group_low[g][k] = GROUP_IDX_W'(b);
              end
            end
            group_count[g] = group_count[g] + 3'd1;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        low_q   <= '0;
      end else if (take_i) begin
        count_q <= group_count;
        low_q   <= group_low;
      end
    end

    always_comb begin
      total = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        group_base[g] = total;
        total = (4'(total) + 4'(count_q[g]) > 4'(COLS)) ? 3'(COLS) : total + count_q[g];
      end
    end

    always_comb begin
      found_o       = '0;
      found_valid_o = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        for (int unsigned k = 0; k < COL_SLOTS; k++) begin
          for (int unsigned j = 0; j < COL_SLOTS; j++) begin
            if (3'(j) < count_q[g] && group_base[g] + 3'(j) == 3'(k)) begin
              found_o[k]       = BIT_W'(g * GROUP_W + 32'(low_q[g][j]));
              found_valid_o[k] = 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
