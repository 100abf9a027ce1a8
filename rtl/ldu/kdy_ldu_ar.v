// Load burst split

module kdy_ldu_ar (
    rem_i,
    eew_i,
    mask_o,
    off_o,
    size_o,
    len_o,
    last_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [KDY_LINE_BYTES-1:0] rem_i;
  input wire [1:0] eew_i;
  output reg [KDY_LINE_BYTES-1:0] mask_o;
  output reg [5:0] off_o;
  output reg [2:0] size_o;
  output reg [1:0] len_o;
  output reg last_o;

  localparam [2:0] SIZE_BEAT = 3'd4;

  // Lowest set bit of a 16-bit vector
  function automatic [3:0] lowest16;
    input [15:0] bits;
    reg [4:0] k;
    begin
      lowest16 = 4'd0;
      for (k = 15; k < 16; k = k - 1) begin
        if (bits[k[3:0]]) begin
          lowest16 = k[3:0];
        end
      end
    end
  endfunction

  integer i;

  // Take full beats in runs of up to four, else up to four elements of one beat
  reg [3:0] beat_any;
  reg [3:0] beat_full;
  reg [1:0] first_beat;
  reg [15:0] beat_bytes;
  reg [3:0] first_byte;
  reg [31:0] run_bytes;
  reg [4:0] second_at;
  reg [4:0] third_at;
  reg [4:0] fourth_at;
  reg [2:0] beat_index;
  reg [4:0] elem_bytes;
  reg [2:0] run_len;
  reg [4:0] run_span;
  reg [16:0] narrow_mask;
  reg run_open;
  reg full_last;
  reg beats_above;
  reg [3:0] rest_zero;

  always @* begin
    beat_index = 3'd0;
    off_o      = 6'd0;
    size_o     = SIZE_BEAT;
    len_o      = 2'd0;
    for (i = 0; i < 4; i = i + 1) begin
      beat_any[i]  = |rem_i[i*16+:16];
      beat_full[i] = &rem_i[i*16+:16];
    end
    first_beat = beat_any[0] ? 2'd0 : beat_any[1] ? 2'd1 : beat_any[2] ? 2'd2 : 2'd3;
    beat_bytes = rem_i[first_beat*16+:16];
    first_byte = lowest16(beat_bytes);
    run_bytes = {16'd0, beat_bytes} >> first_byte;
    elem_bytes = 5'd1 << eew_i;
    second_at = elem_bytes;
    third_at = elem_bytes << 1;
    fourth_at = third_at + elem_bytes;
    mask_o = 64'd0;
    if (beat_full[first_beat]) begin
      run_len = 3'd1;
      if (first_beat < 2'd3 && beat_full[first_beat+2'd1]) begin
        run_len = 3'd2;
        if (first_beat < 2'd2 && beat_full[first_beat+2'd2]) begin
          run_len = 3'd3;
          if (first_beat == 2'd0 && beat_full[3]) begin
            run_len = 3'd4;
          end
        end
      end
      run_span    = 5'd0;
      narrow_mask = 17'd0;
      for (i = 0; i < 4; i = i + 1) begin
        beat_index = i[2:0];
        if (beat_index >= {1'b0, first_beat} && beat_index < {1'b0, first_beat} + run_len) begin
          mask_o[i*16+:16] = 16'hffff;
        end
      end
      off_o  = {first_beat, 4'd0};
      size_o = SIZE_BEAT;
    end else begin
      run_len = 3'd1;
      if (run_bytes[second_at]) begin
        run_len = 3'd2;
        if (run_bytes[third_at]) begin
          run_len = 3'd3;
          if (run_bytes[fourth_at]) begin
            run_len = 3'd4;
          end
        end
      end
      run_span    = {2'd0, run_len} << eew_i;
      narrow_mask = ((17'd1 << run_span) - 17'd1) << first_byte;
      mask_o[first_beat*16+:16] = narrow_mask[15:0];
      off_o  = {first_beat, first_byte};
      size_o = {1'b0, eew_i};
    end
    len_o = run_len[1:0] - 2'd1;
  end

  // Find whether the burst takes every remaining byte. The test looks at the beats and
  // bytes past the run directly, so that it runs beside the mask instead of behind it.
  always @* begin
    run_open    = 1'b1;
    full_last   = 1'b1;
    beats_above = 1'b0;
    for (i = 1; i < 4; i = i + 1) begin
      if (i > first_beat) begin
        beats_above = beats_above | beat_any[i];
        if (!(run_open && beat_full[i])) begin
          run_open  = 1'b0;
          full_last = full_last & ~beat_any[i];
        end
      end
    end
    for (i = 0; i < 4; i = i + 1) begin
      rest_zero[i] = ~|(run_bytes >> ({3'd0, i[2:0] + 3'd1} << eew_i));
    end
    if (beat_full[first_beat]) begin
      last_o = full_last;
    end else begin
      last_o = ~beats_above & rest_zero[len_o];
    end
  end

  // Beat 3 is the default first beat, and a run never reaches bit 16
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, beat_any[3], narrow_mask[16]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
