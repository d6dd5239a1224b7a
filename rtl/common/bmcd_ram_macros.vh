// ASAP7 memory macro table

localparam integer BMCD_FLOP_RAM_BITS = 4096;
localparam integer BMCD_MACRO_OVERHEAD = 200;

// List the one-port macros
// Costs are the LEF footprint with a 2 um placement halo, in square microns.
localparam integer BMCD_SP_MACROS = 15;

function integer bmcd_sp_depth;
  input integer index;
  begin
    case (index)
      0: bmcd_sp_depth = 2048;
      1, 2, 3, 9, 10: bmcd_sp_depth = 256;
      4: bmcd_sp_depth = 128;
      11: bmcd_sp_depth = 512;
      14: bmcd_sp_depth = 32;
      default: bmcd_sp_depth = 64;
    endcase
  end
endfunction

function integer bmcd_sp_width;
  input integer index;
  begin
    case (index)
      0: bmcd_sp_width = 39;
      1: bmcd_sp_width = 256;
      2: bmcd_sp_width = 34;
      3: bmcd_sp_width = 32;
      4: bmcd_sp_width = 64;
      5: bmcd_sp_width = 256;
      6: bmcd_sp_width = 28;
      7: bmcd_sp_width = 25;
      8: bmcd_sp_width = 21;
      9: bmcd_sp_width = 128;
      10: bmcd_sp_width = 64;
      11: bmcd_sp_width = 8;
      12: bmcd_sp_width = 22;
      13: bmcd_sp_width = 20;
      default: bmcd_sp_width = 46;
    endcase
  end
endfunction

function integer bmcd_sp_cost;
  input integer index;
  begin
    case (index)
      0: bmcd_sp_cost = 4151;
      1: bmcd_sp_cost = 3278;
      2: bmcd_sp_cost = 595;
      3: bmcd_sp_cost = 569;
      4: bmcd_sp_cost = 530;
      5: bmcd_sp_cost = 1892;
      6: bmcd_sp_cost = 186;
      7: bmcd_sp_cost = 171;
      8: bmcd_sp_cost = 145;
      9: bmcd_sp_cost = 1823;
      10: bmcd_sp_cost = 953;
      11: bmcd_sp_cost = 376;
      12: bmcd_sp_cost = 150;
      13: bmcd_sp_cost = 142;
      default: bmcd_sp_cost = 153;
    endcase
  end
endfunction

// List the two-port register files
localparam integer BMCD_RF_MACROS = 3;

function integer bmcd_rf_depth;
  input integer index;
  begin
    case (index)
      0: bmcd_rf_depth = 128;
      1: bmcd_rf_depth = 64;
      default: bmcd_rf_depth = 32;
    endcase
  end
endfunction

function integer bmcd_rf_width;
  input integer index;
  begin
    case (index)
      0, 1: bmcd_rf_width = 64;
      default: bmcd_rf_width = 46;
    endcase
  end
endfunction

function integer bmcd_rf_cost;
  input integer index;
  begin
    case (index)
      0: bmcd_rf_cost = 465;
      1: bmcd_rf_cost = 396;
      default: bmcd_rf_cost = 210;
    endcase
  end
endfunction

// Count tiles along one dimension
function integer bmcd_tiles;
  input integer size;
  input integer tile;
  begin
    bmcd_tiles = (size + tile - 1) / tile;
  end
endfunction

// Pick the cheapest tiling
// Every extra macro also adds a clock pin that toggles on each access, so
// a fixed overhead per macro steers away from many narrow tiles.
function integer bmcd_best_macro;
  input integer depth;
  input integer width;
  input integer two_port;
  integer index;
  integer count;
  integer tiles;
  integer cost;
  integer best_cost;
  begin
    bmcd_best_macro = 0;
    best_cost = -1;
    count = two_port != 0 ? BMCD_RF_MACROS : BMCD_SP_MACROS;
    for (index = 0; index < count; index = index + 1) begin
      if (two_port != 0) begin
        tiles = bmcd_tiles(depth, bmcd_rf_depth(index)) * bmcd_tiles(width, bmcd_rf_width(index));
        cost  = tiles * (bmcd_rf_cost(index) + BMCD_MACRO_OVERHEAD);
      end else begin
        tiles = bmcd_tiles(depth, bmcd_sp_depth(index)) * bmcd_tiles(width, bmcd_sp_width(index));
        cost  = tiles * (bmcd_sp_cost(index) + BMCD_MACRO_OVERHEAD);
      end
      if (best_cost < 0 || cost < best_cost) begin
        best_cost = cost;
        bmcd_best_macro = index;
      end
    end
  end
endfunction
