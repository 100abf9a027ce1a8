// Load burst split testbench

module tb_ldu_ar;

  logic [63:0] rem_i;
  logic [ 1:0] eew_i;
  logic [63:0] mask_o;
  logic [ 5:0] off_o;
  logic [ 2:0] size_o;
  logic [ 1:0] len_o;
  logic        last_o;

  kdy_ldu_ar u_dut (
      .rem_i (rem_i),
      .eew_i (eew_i),
      .mask_o(mask_o),
      .off_o (off_o),
      .size_o(size_o),
      .len_o (len_o),
      .last_o(last_o)
  );

  int errors = 0;
  int aligned_errors = 0;
  int requests = 0;
  int bursts = 0;
  int aligned_requests = 0;
  int narrow_sizes[4][4];

  // Widest aligned chunk at byte pos whose bytes are all left, no wider than EEW
  function automatic int widest(input logic [63:0] bytes, input int pos, input int eew);
    int size;
    for (size = eew; size > 0; size--) begin
      if (pos % (1 << size) == 0 && &((bytes >> pos) | (64'hffff_ffff_ffff_ffff << (1 << size)))) begin
        return size;
      end
    end
    return 0;
  endfunction

  // Bytes that a burst reads
  function automatic logic [63:0] burst_bytes(input int off, input int size, input int len);
    logic [63:0] bytes;
    bytes = '0;
    for (int t = 0; t <= len; t++) begin
      for (int b = 0; b < (1 << size); b++) begin
        if (off + t * (1 << size) + b < 64) begin
          bytes[off+t*(1<<size)+b] = 1'b1;
        end
      end
    end
    return bytes;
  endfunction

  // Whether every EEW block of the bytes is either all set or all clear
  function automatic bit elements_aligned(input logic [63:0] bytes, input int eew);
    logic [63:0] block;
    for (int at = 0; at < 64; at += 1 << eew) begin
      block = (bytes >> at) & ~(64'hffff_ffff_ffff_ffff << (1 << eew));
      if (block != 0 && block != ~(64'hffff_ffff_ffff_ffff << (1 << eew))) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic fail(input string what, input logic [63:0] start, input logic [63:0] left,
                      input int eew);
    errors++;
    if (elements_aligned(start, eew)) begin
      aligned_errors++;
    end
    if (errors <= 10) begin
      $display("ERROR %s: request %h eew %0d left %h, got off %0d size %0d len %0d mask %h last %b",
               what, start, eew, left, off_o, size_o, len_o, mask_o, last_o);
    end
  endtask

  // Walk one request into bursts and check each against the reference split
  task automatic walk(input logic [63:0] start, input int eew);
    logic [63:0] left;
    logic [63:0] want_mask;
    int want_off;
    int want_size;
    int want_len;
    int p;
    int beat;
    bit aligned;
    aligned = elements_aligned(start, eew);
    left = start;
    requests++;
    if (aligned) begin
      aligned_requests++;
    end
    eew_i = 2'(eew);
    for (int step = 0; step < 64 && left != 0; step++) begin
      rem_i = left;
      #1;
      bursts++;

      // Reference: full beats in runs, else chunks of one size within the beat
      p = 0;
      while (!left[p]) begin
        p++;
      end
      beat = p / 16;
      if (&left[beat*16+:16]) begin
        want_off  = beat * 16;
        want_size = 4;
        want_len  = 0;
        while (want_len < 3 && beat + want_len + 1 < 4 && &left[(beat+want_len+1)*16+:16]) begin
          want_len++;
        end
      end else begin
        want_off  = p;
        want_size = widest(left, p, eew);
        want_len  = 0;
        while (want_len < 3 && p + (want_len + 1) * (1 << want_size) < beat * 16 + 16 &&
               left[p+(want_len+1)*(1<<want_size)] &&
               widest(left, p + (want_len + 1) * (1 << want_size), eew) == want_size) begin
          want_len++;
        end
      end
      want_mask = burst_bytes(want_off, want_size, want_len);

      if (off_o != 6'(want_off) || size_o != 3'(want_size) || len_o != 2'(want_len)) begin
        fail($sformatf("burst, want off %0d size %0d len %0d", want_off, want_size, want_len),
             start, left, eew);
      end
      if (mask_o != want_mask) begin
        fail($sformatf("mask, want %h", want_mask), start, left, eew);
      end
      if ((mask_o & ~left) != 0) begin
        fail("byte read that is not active or was read before", start, left, eew);
      end
      if (size_o != 3'd4 && (size_o > 3'(eew) || off_o % (6'd1 << size_o) != 0)) begin
        fail("chunk wider than EEW or unaligned", start, left, eew);
      end
      if (size_o != 3'd4 && aligned && size_o != 3'(eew)) begin
        fail("aligned request read in chunks other than its elements", start, left, eew);
      end
      if (size_o != 3'd4) begin
        narrow_sizes[eew][size_o]++;
      end
      if (last_o != ((left & ~mask_o) == 0)) begin
        fail("last", start, left, eew);
      end
      left = left & ~mask_o;
      if (last_o) begin
        break;
      end
    end
    if (left != 0) begin
      fail("bytes never read", start, left, eew);
    end
  endtask

  // Place a 16-bit pattern in one beat, with other beats empty, full or random
  function automatic logic [63:0] place(input logic [15:0] pattern, input int beat);
    logic [63:0] bytes;
    bytes = '0;
    for (int b = 0; b < 4; b++) begin
      if (b == beat) begin
        bytes[b*16+:16] = pattern;
      end else begin
        case ($urandom_range(3))
          0: bytes[b*16+:16] = 16'h0000;
          1: bytes[b*16+:16] = 16'hffff;
          default: bytes[b*16+:16] = 16'($urandom);
        endcase
      end
    end
    return bytes;
  endfunction

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_ldu_ar: seed %0d", seed);

    // Every beat pattern at every EEW, alone in beat 0 and among other beats
    for (int eew = 0; eew < 4; eew++) begin
      $display("sweep: every beat pattern at eew %0d", 8 << eew);
      for (int pattern = 1; pattern < 65536; pattern++) begin
        walk({48'd0, 16'(pattern)}, eew);
        walk(place(16'(pattern), pattern % 4), eew);
      end
    end

    // Random whole lines
    $display("random: 200000 lines");
    for (int n = 0; n < 200000; n++) begin
      walk({$urandom, $urandom} | (n % 2 ? 64'd0 : {$urandom, $urandom}), $urandom_range(3));
    end

    for (int eew = 0; eew < 4; eew++) begin
      for (int size = 0; size <= eew; size++) begin
        if (narrow_sizes[eew][size] == 0) begin
          errors++;
          $display("ERROR eew %0d never read a chunk of %0d bytes", 8 << eew, 1 << size);
        end
      end
    end
    $display("checked %0d requests (%0d aligned), %0d bursts, %0d errors (%0d in aligned requests)",
             requests, aligned_requests, bursts, errors, aligned_errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "tb_ldu_ar failed");
    end
    $finish;
  end

endmodule
