// =============================================================================
// bat_tag_map_cov.sv: footprint mapper cover points
// =============================================================================

module bat_tag_map_cov
  import bat_pkg::*;
#(
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic      [   TEXEL_W-1:0] buf_width,
    input logic      [   TEXEL_W-1:0] buf_height,
    input logic                       pair_valid_s1,
    input bat_pair_t [PAIR_LANES-1:0] pair_s1,
    input logic      [PAIR_LANES-1:0] split_s2,
    input logic                       step_stall
);

  typedef bat_pair_t [PAIR_LANES-1:0] group_t;

  typedef logic signed [TEXEL_W:0] edge_t;

  // ===========================================================================
  // Sample classes
  // ===========================================================================
  localparam int U_ON_TILE_EDGE = 0;
  localparam int V_ON_TILE_EDGE = 1;
  localparam int U_ACROSS_TILES = 2;
  localparam int V_ACROSS_TILES = 3;
  localparam int LEFT_EDGE = 4;
  localparam int RIGHT_EDGE = 5;
  localparam int TOP_EDGE = 6;
  localparam int BOTTOM_EDGE = 7;
  localparam int OUTSIDE = 8;

  // Position against one axis: on a tile edge, across two tiles, straddling
  // the first or last texel, or wholly outside
  function automatic logic on_tile_edge(logic signed [COORD_W-1:0] coord);
    return coord[COORD_FRAC+1:0] == '0;
  endfunction

  function automatic logic across_tiles(logic signed [COORD_W-1:0] coord);
    return (coord[COORD_FRAC+:2] == 2'b11) && (coord[COORD_FRAC-1:0] != '0);
  endfunction

  function automatic edge_t texel_of(logic signed [COORD_W-1:0] coord);
    return edge_t'($signed(coord[COORD_W-1:COORD_FRAC]));
  endfunction

  function automatic logic straddles(logic signed [COORD_W-1:0] coord, edge_t texel);
    return (texel_of(coord) == texel) && (coord[COORD_FRAC-1:0] != '0);
  endfunction

  function automatic logic beyond(logic signed [COORD_W-1:0] coord, edge_t size);
    return (texel_of(coord) < edge_t'(-1)) || (texel_of(coord) >= size);
  endfunction

  function automatic logic wide_step(logic signed [COORD_W-1:0] first,
                                     logic signed [COORD_W-1:0] second);
    edge_t delta;
    delta = texel_of(second) - texel_of(first);
    return (delta > edge_t'(2)) || (delta < edge_t'(-2));
  endfunction

  function automatic logic any_sample(group_t group, int kind, logic [TEXEL_W-1:0] width,
                                      logic [TEXEL_W-1:0] height);
    logic found;
    found = 1'b0;
    for (int index = 0; index < 2 * PAIR_LANES; index++) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        bat_pair_t pair;
        bat_chan_coord_t coord;
        logic used;
        logic meets;
        int pix;
        pair = group[index/2];
        pix = index % 2;
        coord = pair.pix[pix].chan[chan];
        used = ((PIX_PER_CLK == 1) ? (pix == 0 && pair.pix_valid != '0) : pair.pix_valid[pix])
            && !pair.empty && !coord.invalid;
        case (kind)
          U_ON_TILE_EDGE: meets = on_tile_edge(coord.u);
          V_ON_TILE_EDGE: meets = on_tile_edge(coord.v);
          U_ACROSS_TILES: meets = across_tiles(coord.u);
          V_ACROSS_TILES: meets = across_tiles(coord.v);
          LEFT_EDGE: meets = straddles(coord.u, edge_t'(-1));
          RIGHT_EDGE: meets = straddles(coord.u, edge_t'({1'b0, width}) - edge_t'(1));
          TOP_EDGE: meets = straddles(coord.v, edge_t'(-1));
          BOTTOM_EDGE: meets = straddles(coord.v, edge_t'({1'b0, height}) - edge_t'(1));
          OUTSIDE:
          meets = beyond(coord.u, edge_t'({1'b0, width})) ||
              beyond(coord.v, edge_t'({1'b0, height}));
          default: meets = 1'b0;
        endcase
        if (used && meets) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  function automatic logic wide_pair(group_t group);
    logic found;
    found = 1'b0;
    for (int index = 0; index < PAIR_LANES * NUM_CHANNELS; index++) begin
      bat_pair_t pair;
      bat_chan_coord_t first;
      bat_chan_coord_t second;
      pair   = group[index/NUM_CHANNELS];
      first  = pair.pix[0].chan[index%NUM_CHANNELS];
      second = pair.pix[1].chan[index%NUM_CHANNELS];
      if ((pair.pix_valid == 2'b11) && !pair.empty && !first.invalid && !second.invalid
          && (wide_step(
              first.u, second.u
          ) || wide_step(
              first.v, second.v
          ))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // ===========================================================================
  // Steps over two texels
  // ===========================================================================
  // One pixel per clock never splits
  if (PIX_PER_CLK > 1) begin : g_steps
    c_step_over_two_texels :
    cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && wide_pair(pair_s1));

    c_pair_split :
    cover property (@(posedge clk) disable iff (!rst_n) step_stall);
  end

  if (PAIR_LANES > 1) begin : g_lane_splits
    c_split_one_lane :
    cover property (@(posedge clk) disable iff (!rst_n) step_stall && (split_s2 != '1));

    c_split_every_lane :
    cover property (@(posedge clk) disable iff (!rst_n) step_stall && (split_s2 == '1));
  end

  // ===========================================================================
  // Tile edges
  // ===========================================================================
  c_u_on_tile_edge :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, U_ON_TILE_EDGE, buf_width, buf_height
  ));

  c_v_on_tile_edge :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, V_ON_TILE_EDGE, buf_width, buf_height
  ));

  c_u_across_tiles :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, U_ACROSS_TILES, buf_width, buf_height
  ));

  c_v_across_tiles :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, V_ACROSS_TILES, buf_width, buf_height
  ));

  // ===========================================================================
  // Buffer edges and outside
  // ===========================================================================
  c_left_edge :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, LEFT_EDGE, buf_width, buf_height
  ));

  c_right_edge :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, RIGHT_EDGE, buf_width, buf_height
  ));

  c_top_edge :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, TOP_EDGE, buf_width, buf_height
  ));

  c_bottom_edge :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, BOTTOM_EDGE, buf_width, buf_height
  ));

  c_outside_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) pair_valid_s1 && any_sample(
      pair_s1, OUTSIDE, buf_width, buf_height
  ));

endmodule

bind bat_tag_map bat_tag_map_cov #(.PIX_PER_CLK(PIX_PER_CLK)) u_bat_tag_map_cov (.*);
