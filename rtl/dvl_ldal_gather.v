`include "dvl_defs.vh"

module dvl_ldal_gather #(
    parameter VLEN = 1024,
    parameter NLANES = 8,
    parameter AXI_DATA_W = 512,
    parameter NTRK = 64,
    parameter LQ_DEPTH = 8,
    parameter SQ_DEPTH = 8,
    parameter WBQ_DEPTH = 8,
    parameter NRP = 128,
    parameter TLB_SETS = 16,
    parameter TLB_WAYS = 4,
    parameter TLB_SP = 8,
    parameter NWALK = 2,
    parameter NADDR = 4,
    parameter NPARK = 8,
    parameter PA_W = 48,
    parameter AGE_W = 8,
    parameter PREG_W = 6,
    parameter SIG_W = 32
) (
    beat_data,
    beat,
    map,
    eew,
    err_ofs,
    err_single,
    fault_slot,
    hold_first,
    hold_value,
    packed_data,
    packed_map,
    entry_any,
    first_index,
    last_index,
    error_any,
    fault_index,
    fault_ofs
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam BB_LOG = $clog2(BEAT_BYTES);
  localparam BBW = BEAT_BYTES / 8;
  localparam ENTRY_W = 7;

  input [AXI_DATA_W-1:0] beat_data;
  input [BEAT_W-1:0] beat;
  input [MAP_W-1:0] map;
  input [1:0] eew;
  input [5:0] err_ofs;
  input err_single;
  input fault_slot;
  input hold_first;
  input [63:0] hold_value;
  output reg [511:0] packed_data;
  output reg [63:0] packed_map;
  output entry_any;
  output [2:0] first_index;
  output [2:0] last_index;
  output error_any;
  output [2:0] fault_index;
  output reg [5:0] fault_ofs;

  // entries of the run
  wire [RUN_MAX-1:0] valid;
  wire [RUN_MAX-1:0] in_beat;
  wire [RUN_MAX-1:0] at_error;
  wire [RUN_MAX*64-1:0] value;

  genvar e;
  generate
    for (e = 0; e < RUN_MAX; e = e + 1) begin : g_entry
      wire [5:0] ofs = map[ENTRY_W*e+:6];
      wire [63:0] word;
      wire beat_hit;

      assign valid[e] = map[ENTRY_W*e+6];

      if (BEATS > 1) begin : g_beats
        assign beat_hit = valid[e] && ofs[5:BB_LOG] == beat;
      end else begin : g_one_beat
        wire unused_beat = &{1'b0, beat};
        assign beat_hit = valid[e];
      end

      // a line read fails from its beat start, a single-element read only at its own entry,
      // because entries read before it may lie at higher offsets of the beat
      assign at_error[e] = beat_hit && (err_single ? ofs == err_ofs : ofs >= err_ofs);

      // element bytes from the beat, aligned to bit 0
      if (BBW > 1) begin : g_words
        wire [BB_LOG-4:0] word_index = ofs[BB_LOG-1:3];
        assign word = beat_data[64*word_index+:64];
      end else begin : g_one_word
        assign word = beat_data[63:0];
      end

      // entry 0 can take the held field of a segment instead of the beat
      if (e == 0) begin : g_hold
        assign in_beat[e]  = beat_hit || hold_first;
        assign value[63:0] = hold_first ? hold_value : word >> {ofs[2:0], 3'b000};
      end else begin : g_beat
        assign in_beat[e] = beat_hit;
        assign value[64*e+:64] = word >> {ofs[2:0], 3'b000};
      end
    end
  endgenerate

  // entry i at bytes i x EB upward
  integer i;

  always @* begin
    packed_data = 512'd0;
    packed_map  = 64'd0;
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      case (eew)
        2'd0: begin
          packed_data[8*i+:8] = value[64*i+:8];
          packed_map[i+:1] = in_beat[i+:1];
        end
        2'd1: begin
          packed_data[16*i+:16] = value[64*i+:16];
          packed_map[2*i+:2] = {2{in_beat[i]}};
        end
        2'd2: begin
          packed_data[32*i+:32] = value[64*i+:32];
          packed_map[4*i+:4] = {4{in_beat[i]}};
        end
        default: begin
          packed_data[64*i+:64] = value[64*i+:64];
          packed_map[8*i+:8] = {8{in_beat[i]}};
        end
      endcase
    end
  end

  // item bounds and the fault entry: the first valid entry of a FAULT slot, or the first entry of
  // the beat at the error
  wire [7:0] fault_pick = fault_slot ? valid : at_error;

  assign entry_any   = |in_beat;
  assign first_index = lowest_of_eight(in_beat);
  assign last_index  = highest_of_eight(in_beat);
  assign error_any   = |at_error;
  assign fault_index = lowest_of_eight(fault_pick);

  integer f;

  always @* begin
    fault_ofs = map[5:0];
    for (f = 1; f < RUN_MAX; f = f + 1) begin
      if (fault_index == f[2:0]) fault_ofs = map[ENTRY_W*f+:6];
    end
  end

endmodule
