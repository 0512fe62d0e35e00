#!/usr/bin/env python3
"""Writes abt_bptc_tables_pkg.sv, the partition, anchor and weight tables of BC6H and BC7.

The figures are typed in from the Khronos Data Format Specification, section
"BPTC Compressed Texture Image Formats" (partition tables for 2 and 3 subsets,
anchor index tables and interpolation factors).
"""
from pathlib import Path

SHAPES = 64
TEXELS = 16

# Subset of texels 0..15 (x-major) per shape of the 2-subset table
PARTITION_2 = [
    "0011001100110011", "0001000100010001", "0111011101110111", "0001001100110111",
    "0000000100010011", "0011011101111111", "0001001101111111", "0000000100110111",
    "0000000000010011", "0011011111111111", "0000000101111111", "0000000000010111",
    "0001011111111111", "0000000011111111", "0000111111111111", "0000000000001111",
    "0000100011101111", "0111000100000000", "0000000010001110", "0111001100010000",
    "0011000100000000", "0000100011001110", "0000000010001100", "0111001100110001",
    "0011000100010000", "0000100010001100", "0110011001100110", "0011011001101100",
    "0001011111101000", "0000111111110000", "0111000110001110", "0011100110011100",
    "0101010101010101", "0000111100001111", "0101101001011010", "0011001111001100",
    "0011110000111100", "0101010110101010", "0110100101101001", "0101101010100101",
    "0111001111001110", "0001001111001000", "0011001001001100", "0011101111011100",
    "0110100110010110", "0011110011000011", "0110011010011001", "0000011001100000",
    "0100111001000000", "0010011100100000", "0000001001110010", "0000010011100100",
    "0110110010010011", "0011011011001001", "0110001110011100", "0011100111000110",
    "0110110011001001", "0110001100111001", "0111111010000001", "0001100011100111",
    "0000111100110011", "0011001111110000", "0010001011101110", "0100010001110111",
]

# Subset of texels 0..15 per shape of the 3-subset table
PARTITION_3 = [
    "0011001102212222", "0001001122112221", "0000200122112211", "0222002200110111",
    "0000000011221122", "0011001100220022", "0022002211111111", "0011001122112211",
    "0000000011112222", "0000111111112222", "0000111122222222", "0012001200120012",
    "0112011201120112", "0122012201220122", "0011011211221222", "0011200122002220",
    "0001001101121122", "0111001120012200", "0000112211221122", "0022002200221111",
    "0111011102220222", "0001000122212221", "0000001101220122", "0000110022102210",
    "0122012200110000", "0012001211222222", "0110122112210110", "0000011012211221",
    "0022110211020022", "0110011020022222", "0011012201220011", "0000200022112221",
    "0000000211221222", "0222002200120011", "0011001200220222", "0120012001200120",
    "0000111122220000", "0120120120120120", "0120201212010120", "0011220011220011",
    "0011112222000011", "0101010122222222", "0000000021212121", "0022112200221122",
    "0022001100220011", "0220122102201221", "0101222222220101", "0000212121212121",
    "0101010101012222", "0222011102220111", "0002111200021112", "0000211221122112",
    "0222011101110222", "0002111211120002", "0110011001102222", "0000000021122112",
    "0110011022222222", "0022001100110022", "0022112211220022", "0000000000002112",
    "0002000100020001", "0222122202221222", "0101222222222222", "0111201122012220",
]

# Anchor texel of subset 1 of the 2-subset table
ANCHOR_2 = [
    15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15,
    15, 2, 8, 2, 2, 8, 8, 15, 2, 8, 2, 2, 8, 8, 2, 2,
    15, 15, 6, 8, 2, 8, 15, 15, 2, 8, 2, 2, 2, 15, 15, 6,
    6, 2, 6, 8, 15, 15, 2, 2, 15, 15, 15, 15, 15, 2, 2, 15,
]

# Anchor texels of subsets 1 and 2 of the 3-subset table
ANCHOR_3_SECOND = [
    3, 3, 15, 15, 8, 3, 15, 15, 8, 8, 6, 6, 6, 5, 3, 3,
    3, 3, 8, 15, 3, 3, 6, 10, 5, 8, 8, 6, 8, 5, 15, 15,
    8, 15, 3, 5, 6, 10, 8, 15, 15, 3, 15, 5, 15, 15, 15, 15,
    3, 15, 5, 5, 5, 8, 5, 10, 5, 10, 8, 13, 15, 12, 3, 3,
]
ANCHOR_3_THIRD = [
    15, 8, 8, 3, 15, 15, 3, 8, 15, 15, 15, 15, 15, 15, 15, 8,
    15, 8, 15, 3, 15, 8, 15, 8, 3, 15, 6, 10, 15, 15, 10, 8,
    15, 3, 15, 10, 10, 8, 9, 10, 6, 15, 8, 15, 3, 6, 6, 8,
    15, 3, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 3, 15, 15, 8,
]

# Interpolation factors out of 64 for 2-, 3- and 4-bit indices
WEIGHT_2 = [0, 21, 43, 64]
WEIGHT_3 = [0, 9, 18, 27, 37, 46, 55, 64]
WEIGHT_4 = [0, 4, 9, 13, 17, 21, 26, 30, 34, 38, 43, 47, 51, 55, 60, 64]

# Typing checks: every anchor lies in its own subset, texel 0 in subset 0
for table, subsets in ((PARTITION_2, "01"), (PARTITION_3, "012")):
    assert len(table) == SHAPES
    for shape in table:
        assert len(shape) == TEXELS and shape[0] == "0" and set(shape) == set(subsets)
for shape in range(SHAPES):
    assert PARTITION_2[shape][ANCHOR_2[shape]] == "1"
    assert PARTITION_3[shape][ANCHOR_3_SECOND[shape]] == "1"
    assert PARTITION_3[shape][ANCHOR_3_THIRD[shape]] == "2"
for weights in (WEIGHT_2, WEIGHT_3, WEIGHT_4):
    steps = len(weights) - 1
    assert all(abs(weight - 64 * i / steps) < 0.5 for i, weight in enumerate(weights))


# Entries are written from the highest index down, as packed arrays want them
def packed(value_w, values, per_line):
    entries = [f"{value_w}'h{value:0{(value_w + 3) // 4}X}" for value in reversed(values)]
    rows = [", ".join(entries[i:i + per_line]) for i in range(0, len(entries), per_line)]
    return "{\n" + ",\n".join(f"    {row}" for row in rows) + "\n  }"


def decimal(value_w, values, per_line):
    entries = [f"{value_w}'d{value}" for value in reversed(values)]
    rows = [", ".join(entries[i:i + per_line]) for i in range(0, len(entries), per_line)]
    return "{\n" + ",\n".join(f"    {row}" for row in rows) + "\n  }"


def subset_bits(shape, bits_per_texel):
    return sum(int(subset) << (bits_per_texel * texel) for texel, subset in enumerate(shape))


text = f"""// Generated by gen_bptc_tables.py: BPTC partition, anchor and weight tables, constant data only
package abt_bptc_tables_pkg;

  // Subset of texel n in bit n, by shape, shape 63 first
  localparam logic [{SHAPES - 1}:0][15:0] PARTITION_2 = {packed(16, [subset_bits(s, 1) for s in PARTITION_2], 8)};

  // Subset of texel n in bits [2n+1:2n], by shape, shape 63 first
  localparam logic [{SHAPES - 1}:0][31:0] PARTITION_3 = {packed(32, [subset_bits(s, 2) for s in PARTITION_3], 8)};

  // Anchor texel of subset 1 of a 2-subset shape, shape 63 first
  localparam logic [{SHAPES - 1}:0][3:0] ANCHOR_2 = {decimal(4, ANCHOR_2, 16)};

  // Anchor texels of subsets 1 and 2 of a 3-subset shape, shape 63 first
  localparam logic [{SHAPES - 1}:0][3:0] ANCHOR_3_SECOND = {decimal(4, ANCHOR_3_SECOND, 16)};
  localparam logic [{SHAPES - 1}:0][3:0] ANCHOR_3_THIRD = {decimal(4, ANCHOR_3_THIRD, 16)};

  // Interpolation weights out of 64, highest index first
  localparam logic [3:0][6:0] WEIGHT_2 = {decimal(7, WEIGHT_2, 16)};
  localparam logic [7:0][6:0] WEIGHT_3 = {decimal(7, WEIGHT_3, 16)};
  localparam logic [15:0][6:0] WEIGHT_4 = {decimal(7, WEIGHT_4, 16)};

  // Subset (0..2) of texel n for a 1-, 2- or 3-subset shape; one subset always gives 0.
  // BC6H uses shapes 0..31 of the 2-subset table.
  function automatic logic [1:0] partition_subset(input logic [1:0] subsets, input logic [5:0] shape,
                                                  input logic [3:0] texel);
    case (subsets)
      2'd2: return {{1'b0, PARTITION_2[shape][texel]}};
      2'd3: return PARTITION_3[shape][2*texel+:2];
      default: return 2'd0;
    endcase
  endfunction

  // Anchor texel of subset 0..2; subset 0 is anchored at texel 0
  function automatic logic [3:0] anchor_texel(input logic [1:0] subsets, input logic [5:0] shape,
                                              input logic [1:0] subset);
    if (subsets == 2'd2 && subset == 2'd1) begin
      return ANCHOR_2[shape];
    end
    if (subsets == 2'd3 && subset == 2'd1) begin
      return ANCHOR_3_SECOND[shape];
    end
    if (subsets == 2'd3 && subset == 2'd2) begin
      return ANCHOR_3_THIRD[shape];
    end
    return 4'd0;
  endfunction

  // Weight (0..64) of index value i for 2-, 3- or 4-bit indices
  function automatic logic [6:0] index_weight(input logic [2:0] index_bits, input logic [3:0] index);
    case (index_bits)
      3'd2: return WEIGHT_2[index[1:0]];
      3'd3: return WEIGHT_3[index[2:0]];
      3'd4: return WEIGHT_4[index];
      default: return 7'd0;
    endcase
  endfunction

endpackage
"""
Path(__file__).with_name("abt_bptc_tables_pkg.sv").write_text(text)
