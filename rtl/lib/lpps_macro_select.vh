// Macro sizes and the cheapest tiling of an array, included in the RAM wrappers
//
// The including module has DEPTH and WIDTH. A wrapper picks among its own
// range of the candidates below with best_macro(first, last).

// Single-port SRAM macros
localparam RAM_32X46 = 0;
localparam RAM_128X64 = 1;
localparam RAM_256X64 = 2;
localparam RAM_256X128 = 3;
localparam RAM_256X256 = 4;
localparam RAM_512X8 = 5;
localparam RAM_2048X39 = 6;

// 1R1W register file macros
localparam REGFILE_32X46 = 7;
localparam REGFILE_64X64 = 8;
localparam REGFILE_128X64 = 9;

// Keep-out around every macro, added to each side length (0.1 um)
localparam HALO = 100;

function integer macro_depth;
  input integer macro;
  begin
    case (macro)
      RAM_32X46:      macro_depth = 32;
      RAM_128X64:     macro_depth = 128;
      RAM_512X8:      macro_depth = 512;
      RAM_2048X39:    macro_depth = 2048;
      REGFILE_32X46:  macro_depth = 32;
      REGFILE_64X64:  macro_depth = 64;
      REGFILE_128X64: macro_depth = 128;
      default:        macro_depth = 256;
    endcase
  end
endfunction

function integer macro_width;
  input integer macro;
  begin
    case (macro)
      RAM_32X46:     macro_width = 46;
      RAM_256X128:   macro_width = 128;
      RAM_256X256:   macro_width = 256;
      RAM_512X8:     macro_width = 8;
      RAM_2048X39:   macro_width = 39;
      REGFILE_32X46: macro_width = 46;
      default:       macro_width = 64;
    endcase
  end
endfunction

// Footprint in 0.1 um squared, from the LEF sizes
function integer macro_area;
  input integer macro;
  begin
    case (macro)
      RAM_32X46:     macro_area = (61 + HALO) * (112 + HALO);
      RAM_128X64:    macro_area = (167 + HALO) * (216 + HALO);
      RAM_256X64:    macro_area = (167 + HALO) * (420 + HALO);
      RAM_256X128:   macro_area = (167 + HALO) * (840 + HALO);
      RAM_256X256:   macro_area = (333 + HALO) * (840 + HALO);
      RAM_512X8:     macro_area = (42 + HALO) * (420 + HALO);
      RAM_2048X39:   macro_area = (203 + HALO) * (1666 + HALO);
      REGFILE_32X46: macro_area = (61 + HALO) * (168 + HALO);
      REGFILE_64X64: macro_area = (84 + HALO) * (280 + HALO);
      default:       macro_area = (84 + HALO) * (336 + HALO);
    endcase
  end
endfunction

function integer macro_cost;
  input integer macro;
  begin
    macro_cost = ((DEPTH + macro_depth(macro) - 1) / macro_depth(macro)) *
        ((WIDTH + macro_width(macro) - 1) / macro_width(macro)) * macro_area(macro);
  end
endfunction

// Lowest candidate on ties
function integer best_macro;
  input integer first;
  input integer last;
  integer macro;
  begin
    best_macro = first;
    for (macro = first + 1; macro <= last; macro = macro + 1) begin
      if (macro_cost(macro) < macro_cost(best_macro)) begin
        best_macro = macro;
      end
    end
  end
endfunction
