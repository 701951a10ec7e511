// SECDED code layout and ASAP7 macro geometry for the RAM wrappers.
package fth_mem_pkg;

  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

  // SECDED LAYOUT
  // A stored word is {overall parity, Hamming checks, data}. Hamming check j
  // covers the codeword positions with bit j set, and data bit i sits at the
  // i-th position that is not a power of two.

  function automatic int unsigned secded_hamming_width(input int unsigned data_width);
    int unsigned width;
    width = 0;
    for (int unsigned bits = 31; bits >= 1; bits--) begin
      if ((1 << bits) >= data_width + bits + 1) width = bits;
    end
    return width;
  endfunction

  function automatic int unsigned secded_check_width(input int unsigned data_width);
    return secded_hamming_width(data_width) + 1;
  endfunction

  function automatic int unsigned secded_position(input int unsigned index);
    int unsigned position;
    position = index + 1;
    for (int unsigned bits = 0; bits < 32; bits++) begin
      if ((1 << bits) <= position) position++;
    end
    return position;
  endfunction

  // MACRO GEOMETRY
  function automatic int unsigned macro_depth(input string name);
    case (name)
      "fakeram7_2048x39": return 2048;
      "fakeram7_256x256": return 256;
      "fakeram7_64x256": return 64;
      "fakeram_256x128": return 256;
      "fakeram_256x64": return 256;
      "fakeram7_256x32": return 256;
      "fakeram7_256x34": return 256;
      "fakeram7_128x64": return 128;
      "fakeram7_64x21": return 64;
      "fakeram7_64x25": return 64;
      "fakeram7_64x28": return 64;
      "fakeram_64x20": return 64;
      "fakeram_64x22": return 64;
      "fakeram_32x46": return 32;
      "fakeram_512x8": return 512;
      "fakeregfile_128x64": return 128;
      "fakeregfile_64x64": return 64;
      "fakeregfile_32x46": return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned macro_width(input string name);
    case (name)
      "fakeram7_2048x39": return 39;
      "fakeram7_256x256": return 256;
      "fakeram7_64x256": return 256;
      "fakeram_256x128": return 128;
      "fakeram_256x64": return 64;
      "fakeram7_256x32": return 32;
      "fakeram7_256x34": return 34;
      "fakeram7_128x64": return 64;
      "fakeram7_64x21": return 21;
      "fakeram7_64x25": return 25;
      "fakeram7_64x28": return 28;
      "fakeram_64x20": return 20;
      "fakeram_64x22": return 22;
      "fakeram_32x46": return 46;
      "fakeram_512x8": return 8;
      "fakeregfile_128x64": return 64;
      "fakeregfile_64x64": return 64;
      "fakeregfile_32x46": return 46;
      default: return 0;
    endcase
  endfunction

  function automatic bit macro_is_regfile(input string name);
    return name inside {"fakeregfile_128x64", "fakeregfile_64x64", "fakeregfile_32x46"};
  endfunction

  // MACRO GRID
  // Words are split over rows of macros and code bits over columns. The last
  // column is padded.
  function automatic int unsigned grid_rows(input int unsigned words, input string name);
    return (words + macro_depth(name) - 1) / macro_depth(name);
  endfunction

  function automatic int unsigned grid_cols(input int unsigned code_width, input string name);
    return (code_width + macro_width(name) - 1) / macro_width(name);
  endfunction

endpackage
