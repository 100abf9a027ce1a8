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

  // Find the first beat with a byte left
  reg [ 3:0] beat_any;
  reg [ 3:0] beat_full;
  reg [ 1:0] first_beat;
  reg [15:0] beat_bytes;
  always @* begin : find_beat
    integer beat;
    for (beat = 0; beat < 4; beat = beat + 1) begin
      beat_any[beat]  = |rem_i[beat*16+:16];
      beat_full[beat] = &rem_i[beat*16+:16];
    end
    first_beat = beat_any[0] ? 2'd0 : beat_any[1] ? 2'd1 : beat_any[2] ? 2'd2 : 2'd3;
    beat_bytes = rem_i[first_beat*16+:16];
  end

  // Mark the aligned blocks of 2, 4 and 8 bytes that are all present and
  // no wider than EEW
  reg [15:0] fit2;
  reg [15:0] fit4;
  reg [15:0] fit8;
  always @* begin : find_fit
    integer pair;
    integer quad;
    integer octet;
    fit2 = 16'd0;
    fit4 = 16'd0;
    fit8 = 16'd0;
    for (pair = 0; pair < 16; pair = pair + 2) begin
      fit2[pair] = (eew_i != 2'd0) & (&beat_bytes[pair+:2]);
    end
    for (quad = 0; quad < 16; quad = quad + 4) begin
      fit4[quad] = eew_i[1] & (&beat_bytes[quad+:4]);
    end
    for (octet = 0; octet < 16; octet = octet + 8) begin
      fit8[octet] = (eew_i == 2'd3) & (&beat_bytes[octet+:8]);
    end
  end

  // Size of the chunk that each byte would start
  wire [15:0] take8 = fit8;
  wire [15:0] take4 = fit4 & ~fit8;
  wire [15:0] take2 = fit2 & ~fit4;
  wire [15:0] take1 = beat_bytes & ~fit2;

  // Count chunks of one size that follow each other. A chunk only continues a
  // run when it is itself the widest at its position, so the run stops where a
  // wider chunk would fit as well as where a byte is missing.
  wire [15:0] run2_1 = take1 & (take1 >> 1);
  wire [15:0] run3_1 = run2_1 & (take1 >> 2);
  wire [15:0] run4_1 = run3_1 & (take1 >> 3);
  wire [15:0] run2_2 = take2 & (take2 >> 2);
  wire [15:0] run3_2 = run2_2 & (take2 >> 4);
  wire [15:0] run4_2 = run3_2 & (take2 >> 6);
  wire [15:0] run2_4 = take4 & (take4 >> 4);
  wire [15:0] run3_4 = run2_4 & (take4 >> 8);
  wire [15:0] run4_4 = run3_4 & (take4 >> 12);
  wire [15:0] run2_8 = take8 & (take8 >> 8);

  // Take the lowest byte left in the beat
  reg  [15:0] first_hot;
  reg  [ 3:0] first_byte;
  always @* begin : find_first
    integer q;
    integer pick;
    for (q = 0; q < 16; q = q + 1) begin
      first_hot[q] = beat_bytes[q] & ~|(beat_bytes << (16 - q));
    end
    first_byte = 4'd0;
    for (pick = 0; pick < 16; pick = pick + 1) begin
      first_byte = first_byte | ({4{first_hot[pick]}} & pick[3:0]);
    end
  end

  // Mark the byte just past the narrow burst. Each start position and run
  // length gives a fixed end, so this is an OR of shifted terms with no adder.
  reg [16:0] end_hot;
  always @* begin
    end_hot = ({1'b0, first_hot & take1 & ~run2_1} << 1) |
              ({1'b0, first_hot & run2_1 & ~run3_1} << 2) |
              ({1'b0, first_hot & run3_1 & ~run4_1} << 3) |
              ({1'b0, first_hot & run4_1} << 4) |
              ({1'b0, first_hot & take2 & ~run2_2} << 2) |
              ({1'b0, first_hot & run2_2 & ~run3_2} << 4) |
              ({1'b0, first_hot & run3_2 & ~run4_2} << 6) |
              ({1'b0, first_hot & run4_2} << 8) |
              ({1'b0, first_hot & take4 & ~run2_4} << 4) |
              ({1'b0, first_hot & run2_4 & ~run3_4} << 8) |
              ({1'b0, first_hot & run3_4 & ~run4_4} << 12) |
              ({1'b0, first_hot & run4_4} << 16) |
              ({1'b0, first_hot & take8 & ~run2_8} << 8) |
              ({1'b0, first_hot & run2_8} << 16);
  end

  // Cover the bytes from the first one up to that end
  reg [15:0] narrow_mask;
  reg [16:0] none_from;
  reg past_end;
  always @* begin : cover_narrow
    integer span;
    integer from;
    past_end = 1'b0;
    for (span = 0; span < 16; span = span + 1) begin
      past_end          = past_end | end_hot[span];
      narrow_mask[span] = beat_bytes[span] & ~past_end;
    end
    for (from = 0; from < 17; from = from + 1) begin
      none_from[from] = ~|({1'b0, beat_bytes} >> from);
    end
  end

  // Select the size and length of the narrow burst
  wire sel_wide = |(first_hot & (take8 | take4));
  wire sel_odd = |(first_hot & (take8 | take2));
  wire len_two = |(first_hot & (run2_1 | run2_2 | run2_4 | run2_8));
  wire len_three = |(first_hot & (run3_1 | run3_2 | run3_4));
  wire len_four = |(first_hot & (run4_1 | run4_2 | run4_4));

  // Take full beats in runs of up to four, else one run of narrow chunks
  // The run mask is built outside the branch, so that its loop index is
  // assigned on every path and synthesis infers no latch for it.
  reg [2:0] run_len;
  reg [2:0] beat_index;
  reg [KDY_LINE_BYTES-1:0] run_mask;
  always @* begin : select_burst
    integer run;
    mask_o  = 64'd0;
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
    for (run = 0; run < 4; run = run + 1) begin
      beat_index = run[2:0];
      run_mask[run*16+:16] = {16{beat_index >= {1'b0, first_beat} &&
                                  beat_index < {1'b0, first_beat} + run_len}};
    end
    if (beat_full[first_beat]) begin
      mask_o = run_mask;
      off_o  = {first_beat, 4'd0};
      size_o = SIZE_BEAT;
      len_o  = run_len[1:0] - 2'd1;
    end else begin
      mask_o[first_beat*16+:16] = narrow_mask;
      off_o = {first_beat, first_byte};
      size_o = {1'b0, sel_wide, sel_odd};
      len_o = {len_three, (len_two & ~len_three) | len_four};
    end
  end

  // Find whether the burst takes every remaining byte. The test looks at the beats and
  // bytes past the run directly, so that it runs beside the mask instead of behind it.
  reg run_open;
  reg full_last;
  reg beats_above;
  always @* begin : find_last
    integer above;
    run_open    = 1'b1;
    full_last   = 1'b1;
    beats_above = 1'b0;
    for (above = 1; above < 4; above = above + 1) begin
      if (above > first_beat) begin
        beats_above = beats_above | beat_any[above];
        if (!(run_open && beat_full[above])) begin
          run_open  = 1'b0;
          full_last = full_last & ~beat_any[above];
        end
      end
    end
    if (beat_full[first_beat]) begin
      last_o = full_last;
    end else begin
      last_o = ~beats_above & (|(end_hot & none_from));
    end
  end

  // Beat 3 is the default first beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, beat_any[3]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
