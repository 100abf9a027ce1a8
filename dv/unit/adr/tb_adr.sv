// Address check testbench

module tb_adr;

  `include "kdy_cfg.vh"
  `include "kdy_isa.vh"
  `include "kdy_uop.vh"

  // A request, with the virtual line, row and beat that decide which pieces may join
  typedef struct packed {
    logic [33:0] line;
    logic [63:0] be;
    logic [10:0] dst_off;
    logic [2:0]  pitch;
    logic        rev;
    logic        last;
    logic [57:0] vline;
    logic [3:0]  row;
    logic [1:0]  beat;
  } req_t;

  typedef struct {
    logic        fault;
    logic        pf;
    logic        af;
    logic [39:0] pa;
  } xlate_t;

  // DUT ports
  logic          clk;
  logic          rst_n;
  logic          seq_adr_valid;
  logic [3:0]    seq_iss_id;
  logic [304:0]  iss_bus;
  logic          sfence;
  logic [1:0]    chk_valid;
  logic [7:0]    chk_id;
  logic [11:0]   chk_eg;
  logic [1:0]    chk_write;
  logic [1:0]    chk_ok;
  logic [255:0]  vrf_v0;
  logic [3:0]    src_upd_valid;
  logic [3:0]    src_upd_id;
  logic [19:0]   src_upd_prog;
  logic          ptw_req_valid;
  logic          ptw_req_ready;
  logic [26:0]   ptw_req_vpn;
  logic          ptw_rsp_valid;
  logic [27:0]   ptw_rsp_ppn;
  logic [1:0]    ptw_rsp_size;
  logic          ptw_rsp_r;
  logic          ptw_rsp_w;
  logic          ptw_rsp_x;
  logic          ptw_rsp_u;
  logic          ptw_rsp_a;
  logic          ptw_rsp_d;
  logic          ptw_rsp_pf;
  logic          ptw_rsp_af;
  logic          req_valid;
  logic          req_store;
  logic          ldu_ready;
  logic          stu_ready;
  logic [3:0]    req_id;
  logic [33:0]   req_line;
  logic [63:0]   req_be;
  logic [10:0]   req_dst_off;
  logic [2:0]    req_pitch;
  logic          req_rev;
  logic          req_last;
  logic          xlt_done;
  logic [3:0]    xlt_id;
  logic          xlt_trap;
  logic [4:0]    xlt_cause;
  logic [63:0]   xlt_tval;
  logic [7:0]    xlt_elem;
  logic          xlt_trim;
  logic          adr_idle;
  logic          idx_chk_valid;
  logic [5:0]    idx_chk_eg;
  logic          idx_rd_req;
  logic [5:0]    idx_rd_eg;
  logic          idx_chk_ok;
  logic          idx_rd_gnt;
  logic [127:0]  idx_rd_data;
  logic          pf_en;
  logic [5:0]    pf_size;
  logic [27:0]   pf_base;
  logic          pf_flush;
  logic          pfq_valid;
  logic          pfq_offered;
  logic [57:0]   pfq_va;
  logic [1:0]    pfq_priv;
  logic          pfq_sum;
  logic          pfq_mxr;
  logic [15:0]   pfq_asid;
  logic          pfq_xlate;
  logic          pfq_take;
  logic          pf_valid;
  logic [33:0]   pf_line;
  logic          pf_priv;
  logic          pf_ready;
  logic          pf_idle;

  kdy_adr u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .seq_adr_valid_i     (seq_adr_valid),
      .seq_iss_id_i        (seq_iss_id),
      .dsp_iss_bus_i       (iss_bus),
      .dsp_sfence_i        (sfence),
      .adr_chk_valid_o     (chk_valid),
      .adr_chk_id_o        (chk_id),
      .adr_chk_eg_o        (chk_eg),
      .adr_chk_write_o     (chk_write),
      .adr_chk_ok_i        (chk_ok),
      .vrf_v0_i            (vrf_v0),
      .adr_src_upd_valid_o (src_upd_valid),
      .adr_src_upd_id_o    (src_upd_id),
      .adr_src_upd_prog_o  (src_upd_prog),
      .adr_idx_chk_valid_o (idx_chk_valid),
      .adr_idx_chk_eg_o    (idx_chk_eg),
      .adr_idx_chk_ok_i    (idx_chk_ok),
      .adr_rd_req_o        (idx_rd_req),
      .adr_rd_eg_o         (idx_rd_eg),
      .adr_rd_gnt_i        (idx_rd_gnt),
      .adr_rd_data_i       (idx_rd_data),
      .ptw_req_valid_o     (ptw_req_valid),
      .ptw_req_ready_i     (ptw_req_ready),
      .ptw_req_vpn_o       (ptw_req_vpn),
      .ptw_rsp_valid_i     (ptw_rsp_valid),
      .ptw_rsp_ppn_i       (ptw_rsp_ppn),
      .ptw_rsp_size_i      (ptw_rsp_size),
      .ptw_rsp_r_i         (ptw_rsp_r),
      .ptw_rsp_w_i         (ptw_rsp_w),
      .ptw_rsp_x_i         (ptw_rsp_x),
      .ptw_rsp_u_i         (ptw_rsp_u),
      .ptw_rsp_a_i         (ptw_rsp_a),
      .ptw_rsp_d_i         (ptw_rsp_d),
      .ptw_rsp_pf_i        (ptw_rsp_pf),
      .ptw_rsp_af_i        (ptw_rsp_af),
      .adr_req_valid_o     (req_valid),
      .adr_req_store_o     (req_store),
      .ldu_req_ready_i     (ldu_ready),
      .stu_req_ready_i     (stu_ready),
      .adr_req_id_o        (req_id),
      .adr_req_line_o      (req_line),
      .adr_req_be_o        (req_be),
      .adr_req_dst_off_o   (req_dst_off),
      .adr_req_pitch_o     (req_pitch),
      .adr_req_rev_o       (req_rev),
      .adr_req_last_o      (req_last),
      .adr_xlt_done_o      (xlt_done),
      .adr_xlt_id_o        (xlt_id),
      .adr_xlt_trap_o      (xlt_trap),
      .adr_xlt_cause_o     (xlt_cause),
      .adr_xlt_tval_o      (xlt_tval),
      .adr_xlt_elem_o      (xlt_elem),
      .adr_xlt_trim_o      (xlt_trim),
      .adr_idle_o          (adr_idle),
      .dsp_pf_en_i         (pf_en),
      .dsp_pf_size_i       (pf_size),
      .dsp_pf_base_i       (pf_base),
      .dsp_pf_flush_i      (pf_flush),
      .pfu_pfq_valid_i     (pfq_valid),
      .pfu_pfq_va_i        (pfq_va),
      .pfu_pfq_priv_i      (pfq_priv),
      .pfu_pfq_sum_i       (pfq_sum),
      .pfu_pfq_mxr_i       (pfq_mxr),
      .pfu_pfq_asid_i      (pfq_asid),
      .pfu_pfq_xlate_i     (pfq_xlate),
      .adr_pfq_take_o      (pfq_take),
      .adr_pf_valid_o      (pf_valid),
      .adr_pf_line_o       (pf_line),
      .adr_pf_priv_o       (pf_priv),
      .axi_pf_ready_i      (pf_ready),
      .adr_pf_idle_o       (pf_idle)
  );

  // Run settings
  int unsigned seed;
  int          num_insns;
  int          fault_pct;
  int          ready_pct;
  logic        element_runs;
  logic        index_vstart_runs;

  // Page tables, one generation per ASID so that sfence can change them
  logic [63:0] table_key;
  int          table_gen [0:3];
  logic [15:0] asid_pool [0:3];
  int          cur_asid_idx;

  // Current instruction and its expected results
  req_t        exp_q[$];
  logic        exp_fault;
  logic        exp_trim;
  logic [4:0]  exp_cause;
  logic [63:0] exp_tval;
  logic [7:0]  exp_elem;
  logic [3:0]  cur_id;
  logic        cur_store;
  logic        cur_element;
  logic        cur_indexed;
  logic [2:0]  exp_pitch;
  logic        exp_rev;

  // Index group of the current indexed access, with the cycle each EG is ready
  logic [7:0]  idx_bytes [0:255];
  int          idx_time [0:15];
  logic        idx_ready [0:15];
  logic        idx_ok_seen [0:15];
  int          s2_base;
  int          s2_cnt;
  int          s2_prog;
  logic        idx_gnt_en;
  logic        cur_masked;
  logic [255:0] cur_v0;
  logic        insn_busy;
  logic        outcome_seen;
  int          v0_time [0:1];
  logic [1:0]  v0_final;
  logic        src_seen;
  int          cycle;

  // Pages the micro-TLB must hold: the last 16 fills since the last flush
  logic [28:0] held_q[$];
  logic [15:0] held_asid;

  // Walker state
  logic        walk_open;
  int          walk_delay;
  logic [26:0] walk_vpn;
  logic [15:0] walk_asid;
  logic [26:0] ptw_rsp_vpn;

  // Forced fault on one page, with every page 4 KB so that no superpage hides it
  logic        force_on;
  logic [26:0] force_vpn;
  logic        force_pf;

  // Fields of a directed access
  logic [2:0]   dir_mode;
  logic         dir_store;
  int           dir_eew;
  int           dir_vl;
  int           dir_vstart;
  logic         dir_vm;
  logic [255:0] dir_v0;
  logic [63:0]  dir_base;
  logic [63:0]  dir_stride;
  int           dir_fields;
  logic         dir_element;

  // Statistics
  int n_reqs;
  int n_traps;
  int n_trims;
  int n_walks;
  int n_empty;
  int n_masked;
  int n_cross;
  int n_late_fault;
  int n_super;
  int n_flush;
  int n_elem;
  int n_split;
  int n_merged;
  int n_field_fault;
  int n_idx_reads;
  int n_idx_insns;
  int n_pitched;
  int n_rev;
  int n_line_cross;
  int n_row_split;
  int n_misaligned;
  int n_straddle;
  int n_straddle_piece;
  int n_straddle_fault_a;
  int n_straddle_fault_b;
  int n_straddle_trim;
  int n_straddle_masked;
  logic exp_cross;
  string cur_desc;
  int    latency;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value ^ table_key;
    x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
    return x ^ (x >> 31);
  endfunction

  // Sv39 leaf for one virtual page: size, frame, permissions, faults
  task automatic walk(input logic [15:0] asid, input logic [26:0] vpn, output logic [1:0] size,
                      output logic [27:0] ppn, output logic [5:0] perm, output logic pf,
                      output logic af);
    logic [63:0] gen;
    logic [63:0] top;
    logic [63:0] mid;
    logic [63:0] leaf;
    logic [63:0] bits;
    int          idx;
    idx = 0;
    for (int i = 0; i < 4; i++) begin
      if (asid_pool[i] == asid) idx = i;
    end
    gen = {16'd0, asid, 32'(table_gen[idx])};
    top = mix({gen[47:0], 7'd1, vpn[26:18]});
    mid = mix({gen[47:0], 7'd2, vpn[26:18]} ^ {37'd0, vpn[17:9], 18'd0});
    if (top[2:0] == 3'd0) begin
      size = KDY_PAGE_1G;
      leaf = top;
    end else if (mid[2:0] == 3'd0) begin
      size = KDY_PAGE_2M;
      leaf = mid;
    end else begin
      size = KDY_PAGE_4K;
      leaf = mix({gen[47:0], 16'd0} ^ {37'd3, vpn});
    end
    bits = mix(leaf);
    ppn  = leaf[40:13];
    // Set R, W, A and D on most pages, X and U on about half
    perm[5] = (bits[6:0] >= 7'(fault_pct));
    perm[4] = (bits[13:7] >= 7'(fault_pct));
    perm[3] = bits[14];
    perm[2] = bits[15];
    perm[1] = (bits[22:16] >= 7'(fault_pct));
    perm[0] = (bits[29:23] >= 7'(fault_pct));
    pf      = (bits[36:30] < 7'(fault_pct / 2));
    af      = ~pf & (bits[43:37] < 7'(fault_pct / 2));
    if (force_on) begin
      size = KDY_PAGE_4K;
      leaf = mix({gen[47:0], 16'd0} ^ {37'd3, vpn});
      ppn  = leaf[40:13];
      if (vpn == force_vpn) begin
        pf = force_pf;
        af = !force_pf;
      end
    end
  endtask

  // Check the page of one byte address in specification order
  task automatic check_page(input logic [63:0] va, input logic xlate, input logic [15:0] asid,
                            input logic [1:0] priv, input logic sum, input logic mxr, input logic store,
                            output logic fault, output logic [4:0] cause, output logic [39:0] pa);
    logic [1:0]  size;
    logic [27:0] ppn;
    logic [5:0]  perm;
    logic        pf;
    logic        af;
    logic        r, w, x, u, a, d;
    logic        denied;
    fault = 1'b0;
    cause = 5'd0;
    pa    = va[39:0];
    if (xlate) begin
      if (va[63:38] != '0 && va[63:38] != '1) begin
        fault = 1'b1;
        cause = store ? 5'd15 : 5'd13;
      end else begin
        walk(asid, va[38:12], size, ppn, perm, pf, af);
        {r, w, x, u, a, d} = perm;
        if (priv == KDY_PRIV_U) denied = !u;
        else denied = u && !sum;
        if (store) denied = denied || !w || !d;
        else denied = denied || !(r || (x && mxr));
        denied = denied || !a;
        if (pf || (!af && denied)) begin
          fault = 1'b1;
          cause = store ? 5'd15 : 5'd13;
        end else if (af) begin
          fault = 1'b1;
          cause = store ? 5'd7 : 5'd5;
        end
        case (size)
          KDY_PAGE_4K: pa = {ppn, va[11:0]};
          KDY_PAGE_2M: pa = {ppn[27:9], va[20:0]};
          default:     pa = {ppn[27:18], va[29:0]};
        endcase
      end
    end else if (va[63:40] != 0) begin
      fault = 1'b1;
      cause = store ? 5'd7 : 5'd5;
    end
  endtask

  // Check one element on its first page, then on the next page when it crosses
  task automatic check_elem(input logic [63:0] va, input int eew_bytes, input logic xlate,
                            input logic [15:0] asid, input logic [1:0] priv, input logic sum,
                            input logic mxr, input logic store, output logic fault,
                            output logic [4:0] cause, output logic [63:0] tval);
    logic [63:0] next_page;
    logic [39:0] pa;
    check_page(va, xlate, asid, priv, sum, mxr, store, fault, cause, pa);
    tval = va;
    next_page = {va[63:12] + 52'd1, 12'd0};
    if (!fault && (va >> 12) != ((va + 64'(eew_bytes - 1)) >> 12)) begin
      check_page(next_page, xlate, asid, priv, sum, mxr, store, fault, cause, pa);
      tval = next_page;
    end
  endtask

  // Translate a byte address already checked
  task automatic translate(input logic [63:0] va, input logic xlate, input logic [15:0] asid,
                           output logic [39:0] pa);
    logic       fault;
    logic [4:0] cause;
    check_page(va, xlate, asid, KDY_PRIV_S, 1'b1, 1'b1, 1'b0, fault, cause, pa);
  endtask

  // Build the expected requests and outcome of one instruction
  task automatic model(input logic [2:0] mode, input logic store, input int eew_bytes,
                       input int vstart, input int evl, input logic masked,
                       input logic [255:0] v0, input logic [63:0] base, input logic xlate,
                       input logic [15:0] asid, input logic [1:0] priv, input logic sum,
                       input logic mxr);
    logic [63:0] va;
    logic [63:0] line_va;
    logic [63:0] tval;
    logic [39:0] pa;
    logic [4:0]  cause;
    logic        fault;
    logic        open;
    logic        straddle;
    logic        masked_straddler;
    req_t        req;
    exp_q.delete();
    masked_straddler = 1'b0;
    exp_fault = 1'b0;
    exp_trim  = 1'b0;
    exp_cause = 5'd0;
    exp_tval  = 64'd0;
    exp_elem  = 8'd0;
    open      = 1'b0;
    exp_cross = 1'b0;
    exp_pitch = 3'd0;
    exp_rev   = 1'b0;
    line_va   = '0;
    req       = '0;
    for (int i = vstart; i < evl; i++) begin
      va = base + 64'(i * eew_bytes);
      straddle = (va >> 12) != ((va + 64'(eew_bytes - 1)) >> 12);
      if (masked && !v0[i]) begin
        if (straddle) masked_straddler = 1'b1;
        continue;
      end
      if (va[2:0] & 3'(eew_bytes - 1)) n_misaligned++;
      check_elem(va, eew_bytes, xlate, asid, priv, sum, mxr, store, fault, cause, tval);
      if (fault) begin
        exp_fault = 1'b1;
        exp_cause = cause;
        exp_tval  = tval;
        exp_elem  = 8'(i);
        exp_trim  = (mode == KDY_MEM_FF) && (i != 0);
        if (straddle && tval == va) n_straddle_fault_a++;
        if (straddle && tval != va) n_straddle_fault_b++;
        if (straddle && exp_trim) n_straddle_trim++;
        if (masked_straddler) n_straddle_masked++;
        break;
      end

      // Give a straddler's bytes in the first page a request of their own after that page's line
      if (straddle) n_straddle++;
      for (int b = 0; b < eew_bytes; b++) begin
        if (!open || (va + 64'(b)) >> 6 != line_va || (straddle && b == 0)) begin
          if (open) exp_q.push_back(req);
          if (open && ((va + 64'(b)) >> 12) != (line_va >> 6)) exp_cross = 1'b1;
          if (straddle && b == 0) n_straddle_piece++;
          open        = 1'b1;
          line_va     = (va + 64'(b)) >> 6;
          translate(va + 64'(b), xlate, asid, pa);
          req         = '0;
          req.line    = pa[39:6];
          req.dst_off = 11'((line_va << 6) - base);
        end
        req.be[(int'(va[5:0]) + b) & 63] = 1'b1;
      end
    end
    if (open && exp_fault) n_late_fault++;
    if (exp_cross) n_cross++;
    if (open && !exp_fault) begin
      req.last = 1'b1;
      exp_q.push_back(req);
    end else begin
      if (open) exp_q.push_back(req);
      req      = '0;
      req.last = 1'b1;
      exp_q.push_back(req);
    end
  endtask

  // Zero-extend index element i from the index EEW
  int idx_bytes_per;
  function automatic logic [63:0] index_of(input int i);
    logic [63:0] value;
    value = '0;
    for (int b = 0; b < idx_bytes_per; b++) value[8*b+:8] = idx_bytes[i * idx_bytes_per + b];
    return value;
  endfunction

  // Choose the pitch of an access: p = q for a stride of q elements with q from nf to 8 and
  // at least 2, otherwise nf
  function automatic int pitch_of(input logic [2:0] mode, input int eew_bytes, input int fields,
                                  input logic [63:0] stride);
    logic signed [63:0] q;
    if (mode != KDY_MEM_STRIDE) return fields;
    if ((stride % 64'(eew_bytes)) != 0) return fields;
    q = $signed(stride) / $signed(64'(eew_bytes));
    if (q >= 2 && q <= 8 && q >= fields) return int'(q);
    return fields;
  endfunction

  // Build the expected pieces of a strided, indexed or segment access: one per segment and line
  task automatic model_element(input logic [2:0] mode, input logic store, input int eew_bytes,
                               input int fields, input logic [63:0] stride, input int vstart,
                               input int evl, input logic masked, input logic [255:0] v0,
                               input logic [63:0] base, input logic xlate, input logic [15:0] asid,
                               input logic [1:0] priv, input logic sum, input logic mxr);
    logic [63:0] seg_va;
    logic [63:0] va;
    logic [63:0] tval;
    logic [39:0] pa;
    logic [4:0]  cause;
    logic        fault;
    req_t        req;
    int          pitch;
    logic        rev;
    int          per_row;
    int          pos;
    int          seg_bytes;
    logic [5:0]  flip;
    exp_q.delete();
    exp_fault = 1'b0;
    exp_trim  = 1'b0;
    exp_cause = 5'd0;
    exp_tval  = 64'd0;
    exp_elem  = 8'd0;
    pitch     = pitch_of(mode, eew_bytes, fields, stride);
    rev       = (mode == KDY_MEM_STRIDE) && fields == 1 && stride == -64'(eew_bytes)
                && (base & 64'(eew_bytes - 1)) == 0;
    per_row   = 16 / eew_bytes;
    seg_bytes = fields * eew_bytes;
    flip      = rev ? 6'(16 - eew_bytes) : 6'd0;
    exp_pitch = 3'(pitch - 1);
    exp_rev   = rev;
    if (pitch > 1) n_pitched++;
    if (rev) n_rev++;
    for (int i = vstart; i < evl; i++) begin
      if (masked && !v0[i]) continue;
      if (mode == KDY_MEM_STRIDE) seg_va = base + 64'(i) * stride;
      else if (mode == KDY_MEM_IDX_UNO || mode == KDY_MEM_IDX_ORD) seg_va = base + index_of(i);
      else seg_va = base + 64'(i * seg_bytes);

      // Check every field before any piece of the segment
      for (int f = 0; f < fields; f++) begin
        va = seg_va + 64'(f * eew_bytes);
        if (va[2:0] & 3'(eew_bytes - 1)) n_misaligned++;
        check_elem(va, eew_bytes, xlate, asid, priv, sum, mxr, store, fault, cause, tval);
        if (fault) begin
          exp_fault = 1'b1;
          exp_cause = cause;
          exp_tval  = tval;
          exp_elem  = 8'(i);
          exp_trim  = (mode == KDY_MEM_FF) && (i != 0);
          if (f != 0) n_field_fault++;
          break;
        end
      end
      if (exp_fault) break;
      if ((seg_va >> 12) != ((seg_va + 64'(seg_bytes - 1)) >> 12)) n_split++;

      // Place segment i = r x E + k at r x 128 + k x pitch x EEW, or element i at i x EEW
      if (pitch == 1) pos = i * eew_bytes;
      else pos = (i / per_row) * 128 + (i % per_row) * pitch * eew_bytes;

      // Send one piece per line of the segment
      req = '0;
      for (int b = 0; b < seg_bytes; b++) begin
        va = seg_va + 64'(b);
        if (b == 0 || va[5:0] == 6'd0) begin
          if (b != 0) begin
            exp_q.push_back(req);
            n_line_cross++;
          end
          translate(va, xlate, asid, pa);
          req         = '0;
          req.line    = pa[39:6];
          req.vline   = va[63:6];
          req.dst_off = 11'(pos + b - int'(va[5:0] ^ flip));
          req.pitch   = 3'(pitch - 1);
          req.rev     = rev;
          req.row     = 4'((pitch == 1) ? pos / 16 : pos / 128);
          req.beat    = va[5:4];
        end
        req.be[va[5:0]] = 1'b1;
      end
      exp_q.push_back(req);
    end
    for (int k = 1; k < exp_q.size(); k++) begin
      if ((pitch > 1 || rev) && exp_q[k].vline == exp_q[k-1].vline && exp_q[k].row != exp_q[k-1].row) n_row_split++;
    end
    if (!exp_fault && exp_q.size() != 0) begin
      exp_q[exp_q.size()-1].last = 1'b1;
    end else begin
      req       = '0;
      req.pitch = 3'(pitch - 1);
      req.rev   = rev;
      req.last  = 1'b1;
      exp_q.push_back(req);
    end
  endtask

  // Tell whether a piece may join the request that starts with another
  function automatic logic joins(input req_t head, input req_t piece);
    return piece.be != 0 && piece.vline == head.vline && piece.dst_off == head.dst_off
           && (head.pitch == 0 && !head.rev || piece.row == head.row) && (!head.rev || piece.beat == head.beat)
           && (piece.be & head.be) == 0;
  endfunction

  // Drive the walker, the ready inputs and the v0 view as registered outputs
  always @(posedge clk) begin
    ptw_req_ready <= ($urandom_range(99) < 70);
    ldu_ready     <= ($urandom_range(99) < ready_pct);
    stu_ready     <= ($urandom_range(99) < ready_pct);
    ptw_rsp_valid <= 1'b0;
    if (!rst_n || sfence) held_q.delete();
    if (!rst_n) held_asid = '0;
    if (!rst_n) begin
      walk_open = 1'b0;
    end else if (walk_open) begin
      if (walk_delay == 0) begin
        logic [1:0]  size;
        logic [27:0] ppn;
        logic [5:0]  perm;
        logic        pf;
        logic        af;
        walk(walk_asid, walk_vpn, size, ppn, perm, pf, af);
        ptw_rsp_valid <= 1'b1;
        ptw_rsp_vpn   <= walk_vpn;
        ptw_rsp_size  <= size;
        if (!pf && !af) begin
          held_q.push_back({size, walk_vpn});
          if (held_q.size() > 16) void'(held_q.pop_front());
        end
        if (size != KDY_PAGE_4K && !pf && !af) n_super++;
        ptw_rsp_ppn   <= ppn;
        {ptw_rsp_r, ptw_rsp_w, ptw_rsp_x, ptw_rsp_u, ptw_rsp_a, ptw_rsp_d} <= perm;
        ptw_rsp_pf    <= pf;
        ptw_rsp_af    <= af;
        walk_open = 1'b0;
      end else begin
        walk_delay = walk_delay - 1;
      end
    end
    if (rst_n && ptw_req_valid && ptw_req_ready) begin
      if (walk_open) $fatal(1, "second walk while one is open");
      if (!insn_busy) $fatal(1, "walk with no instruction");
      foreach (held_q[i]) begin
        if (held_q[i][26:18] == ptw_req_vpn[26:18]
            && (held_q[i][28:27] == KDY_PAGE_1G || held_q[i][17:9] == ptw_req_vpn[17:9])
            && (held_q[i][28:27] != KDY_PAGE_4K || held_q[i][8:0] == ptw_req_vpn[8:0]))
          $fatal(1, "walk for a page the micro-TLB holds");
      end
      walk_open  = 1'b1;
      walk_delay = ($urandom_range(3) == 0) ? $urandom_range(30) : $urandom_range(4);
      walk_vpn   = ptw_req_vpn;
      walk_asid  = asid_pool[cur_asid_idx];
      n_walks++;
    end
    for (int half = 0; half < 2; half++) begin
      if (insn_busy && cur_masked && !src_seen && cycle >= v0_time[half]) begin
        v0_final[half] <= 1'b1;
        vrf_v0[128*half+:128] <= cur_v0[128*half+:128];
      end else begin
        v0_final[half] <= 1'b0;
        vrf_v0[128*half+:128] <= {$urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  assign chk_ok = chk_valid & v0_final;

  // Answer the index check and the index read, with data in the cycle after the grant
  always @(posedge clk) begin
    idx_gnt_en <= ($urandom_range(99) < 70);
    for (int k = 0; k < 16; k++) idx_ready[k] <= insn_busy && cur_indexed && cycle >= idx_time[k];
    if (idx_rd_req && idx_rd_gnt && int'(idx_rd_eg) >= s2_base && int'(idx_rd_eg) < s2_base + s2_cnt) begin
      for (int b = 0; b < 16; b++) idx_rd_data[8*b+:8] <= idx_bytes[16 * (int'(idx_rd_eg) - s2_base) + b];
    end else begin
      idx_rd_data <= {$urandom, $urandom, $urandom, $urandom};
    end
  end

  assign idx_rd_gnt = idx_rd_req & idx_gnt_en;

  always @* begin
    idx_chk_ok = 1'b0;
    if (idx_chk_valid && int'(idx_chk_eg) >= s2_base && int'(idx_chk_eg) < s2_base + s2_cnt)
      idx_chk_ok = idx_ready[int'(idx_chk_eg) - s2_base];
  end

  // Check every output at the clock edge
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      if (req_valid || ptw_req_valid || chk_valid != 0 || src_upd_valid != 0 || xlt_done || idx_chk_valid
          || idx_rd_req || pf_valid || pfq_take || !pf_idle)
        $fatal(1, "output valid during reset");
    end else begin
      if (idx_chk_valid) begin
        if (!cur_indexed || int'(idx_chk_eg) < s2_base || int'(idx_chk_eg) >= s2_base + s2_cnt) begin
          $display("instruction: %s, index group EG %0d count %0d, busy %0d", cur_desc, s2_base, s2_cnt, insn_busy);
          $fatal(1, "index check of EG %0d outside the index group", idx_chk_eg);
        end
        if (idx_chk_ok) idx_ok_seen[int'(idx_chk_eg) - s2_base] = 1'b1;
      end

      // Read an index EG only once its check has passed and while its progress allows
      if (idx_rd_req && idx_rd_gnt) begin
        if (!cur_indexed || int'(idx_rd_eg) < s2_base || int'(idx_rd_eg) >= s2_base + s2_cnt)
          $fatal(1, "index read of EG %0d outside the index group", idx_rd_eg);
        if (!idx_ok_seen[int'(idx_rd_eg) - s2_base])
          $fatal(1, "index EG %0d read before its check passed", idx_rd_eg);
        if (int'(idx_rd_eg) - s2_base < s2_prog)
          $fatal(1, "index EG %0d read below the reported progress %0d", idx_rd_eg, s2_prog);
        n_idx_reads++;
      end

      if (chk_valid != 0) begin
        if (!cur_masked) $fatal(1, "v0 check for an unmasked instruction");
        if (chk_id != {cur_id, cur_id} || chk_eg != {6'd1, 6'd0} || chk_write != 0)
          $fatal(1, "bad v0 check port fields");
      end

      if (src_upd_valid != 0) begin
        if (src_upd_valid[KDY_SRC_S1] || src_upd_valid[KDY_SRC_S3] || src_upd_id != cur_id)
          $fatal(1, "bad progress fields");
        if (src_upd_valid[KDY_SRC_V0]) begin
          if (!cur_masked || src_seen) $fatal(1, "unexpected v0 progress");
          if (src_upd_prog[5*KDY_SRC_V0+:5] != 5'd2) $fatal(1, "bad v0 progress fields");
          src_seen = 1'b1;
        end
        if (src_upd_valid[KDY_SRC_S2]) begin
          if (!cur_indexed) $fatal(1, "index progress for an access without indices");
          if (int'(src_upd_prog[5*KDY_SRC_S2+:5]) < s2_prog || int'(src_upd_prog[5*KDY_SRC_S2+:5]) > s2_cnt)
            $fatal(1, "index progress %0d after %0d of %0d EGs", src_upd_prog[5*KDY_SRC_S2+:5], s2_prog, s2_cnt);
          s2_prog = int'(src_upd_prog[5*KDY_SRC_S2+:5]);
        end
      end

      if (req_valid && (req_store ? stu_ready : ldu_ready)) begin
        req_t exp;
        if (!insn_busy) $fatal(1, "request with no instruction");
        if (exp_q.size() == 0) $fatal(1, "request beyond the expected list");
        exp = exp_q.pop_front();

        // Join every following piece that the merge rule allows
        if (cur_element && exp.be != 0) begin
          req_t head;
          head = exp;
          while (exp_q.size() != 0 && joins(head, exp_q[0])) begin
            exp.be   = exp.be | exp_q[0].be;
            head.be  = exp.be;
            exp.last = exp_q[0].last;
            void'(exp_q.pop_front());
            n_merged++;
          end
        end
        if (req_pitch != exp_pitch || req_rev != exp_rev) begin
          $display("got  pitch %0d rev %0d, want pitch %0d rev %0d", req_pitch, req_rev, exp_pitch, exp_rev);
          $display("instruction: %s", cur_desc);
          $fatal(1, "request layout mismatch");
        end
        if (req_store != cur_store || req_id != cur_id) $fatal(1, "bad request route or ID");
        if (req_be != exp.be || req_last != exp.last
            || (exp.be != 0 && (req_line != exp.line || req_dst_off != exp.dst_off))) begin
          $display("got  line %h be %h dst %0d last %0d", req_line, req_be, req_dst_off, req_last);
          $display("want line %h be %h dst %0d last %0d", exp.line, exp.be, exp.dst_off, exp.last);
          $display("instruction: %s", cur_desc);
          $fatal(1, "request mismatch");
        end
        n_reqs++;
        if (req_be == 0) n_empty++;
        if (cur_element) n_elem++;
      end

      if (xlt_done) begin
        if (!insn_busy || outcome_seen) $fatal(1, "unexpected outcome");
        if (exp_q.size() != 0) $fatal(1, "outcome before the last request");
        if (xlt_id != cur_id || xlt_trap != (exp_fault && !exp_trim) || xlt_trim != exp_trim
            || (exp_fault && (xlt_cause != exp_cause || xlt_tval != exp_tval || xlt_elem != exp_elem))) begin
          $display("got  trap %0d trim %0d cause %0d tval %h elem %0d", xlt_trap, xlt_trim, xlt_cause, xlt_tval, xlt_elem);
          $display("want trap %0d trim %0d cause %0d tval %h elem %0d", exp_fault && !exp_trim, exp_trim, exp_cause, exp_tval, exp_elem);
          $display("instruction: %s", cur_desc);
          $fatal(1, "outcome mismatch");
        end
        if (cur_masked && !src_seen) $fatal(1, "outcome before v0 progress");
        outcome_seen = 1'b1;
        if (xlt_trap) n_traps++;
        if (xlt_trim) n_trims++;
      end
    end
  end

  // Prefetch queue head, region and the AXI master's register

  // Keep the micro-TLB as the specification fills it, with the last 16 good walks since a flush
  // and the ASID of the translated instruction that filled them
  typedef struct packed {
    logic [26:0] vpn;
    logic [1:0]  size;
    logic [27:0] ppn;
    logic [5:0]  perm;
  } leaf_t;

  typedef struct packed {
    logic [33:0] line;
    logic        priv;
  } pf_line_t;

  localparam int PF_PASS = 0;
  localparam int PF_CANON = 1;
  localparam int PF_ASID = 2;
  localparam int PF_MISS = 3;
  localparam int PF_USER = 4;
  localparam int PF_READ = 5;
  localparam int PF_ACCESSED = 6;
  localparam int PF_HIGH = 7;
  localparam int PF_REGION = 8;
  localparam int PF_REASONS = 9;

  leaf_t       tlb_ref[$];
  logic [15:0] tlb_ref_asid;
  pf_line_t    pf_exp_q[$];
  int          pf_offer_pct;
  int          pf_ready_pct;
  int          pf_flush_pct;
  logic        pf_ready_draw;
  logic        pf_region_now;
  logic        pf_region_next;
  logic        pf_was_flush;
  int          n_pf_take;
  int          n_pf_take_busy;
  int          n_pf_defer;
  int          n_pf_lines;
  int          n_pf_flush_drop;
  int          n_pf_super;
  int          n_pf_bare_pass;
  int          n_pf_mxr;
  int          n_pf_machine;
  int          n_pf_reason [0:PF_REASONS-1];

  // Clear the head as the queue's reset does, and refuse lines in a flush as the AXI master does
  assign pfq_valid = pfq_offered && rst_n;
  assign pf_ready  = pf_ready_draw && !pf_flush && !sfence;

  // Classify one line against the reference micro-TLB, in the order the specification gives
  task automatic pf_check(input logic [57:0] va_line, input logic xlate, input logic [1:0] priv,
                          input logic sum, input logic mxr, input logic [15:0] asid,
                          output int reason, output logic [33:0] line);
    logic [63:0] va;
    logic [39:0] pa;
    logic        found;
    logic        r, w, x, u, a, d;
    leaf_t       hit;
    va     = {va_line, 6'd0};
    reason = PF_PASS;
    pa     = va[39:0];
    found  = 1'b0;
    hit    = '0;
    if (xlate) begin
      foreach (tlb_ref[i]) begin
        if (tlb_ref[i].vpn[26:18] == va[38:30]
            && (tlb_ref[i].size == KDY_PAGE_1G || tlb_ref[i].vpn[17:9] == va[29:21])
            && (tlb_ref[i].size != KDY_PAGE_4K || tlb_ref[i].vpn[8:0] == va[20:12])) begin
          found = 1'b1;
          hit   = tlb_ref[i];
        end
      end
      {r, w, x, u, a, d} = hit.perm;
      case (hit.size)
        KDY_PAGE_4K: pa = {hit.ppn, va[11:0]};
        KDY_PAGE_2M: pa = {hit.ppn[27:9], va[20:0]};
        default:     pa = {hit.ppn[27:18], va[29:0]};
      endcase
      if (va[63:38] != '0 && va[63:38] != '1) reason = PF_CANON;
      else if (asid != tlb_ref_asid) reason = PF_ASID;
      else if (!found) reason = PF_MISS;
      else if (priv == KDY_PRIV_U ? !u : (u && !sum)) reason = PF_USER;
      else if (!r && !(x && mxr)) reason = PF_READ;
      else if (!a) reason = PF_ACCESSED;
    end else if (va[63:40] != 0) begin
      reason = PF_HIGH;
    end
    if (reason == PF_PASS && pf_size < 40 && (pa[39:12] >> (pf_size - 12)) != (pf_base >> (pf_size - 12)))
      reason = PF_REGION;
    line = pa[39:6];
    if (reason == PF_PASS && xlate && hit.size != KDY_PAGE_4K) n_pf_super++;
    if (reason == PF_PASS && !xlate) n_pf_bare_pass++;
    if (reason == PF_PASS && xlate && !r) n_pf_mxr++;
    if (reason == PF_PASS && xlate && priv == KDY_PRIV_M) n_pf_machine++;
  endtask

  // Draw a line: on a page the micro-TLB holds, near the current instruction, anywhere, or
  // outside the address space
  task automatic pf_draw();
    logic [63:0] va;
    leaf_t       leaf;
    int          pick;
    va   = {$urandom, $urandom};
    pick = $urandom_range(19);
    if (pick < 11 && tlb_ref.size() != 0) begin
      leaf = tlb_ref[$urandom_range(tlb_ref.size() - 1)];
      case (leaf.size)
        KDY_PAGE_4K: va = {{25{leaf.vpn[26]}}, leaf.vpn, va[11:0]};
        KDY_PAGE_2M: va = {{25{leaf.vpn[26]}}, leaf.vpn[26:9], va[20:0]};
        default:     va = {{25{leaf.vpn[26]}}, leaf.vpn[26:18], va[29:0]};
      endcase
    end else if (pick < 15) begin
      va = pick_base(1'b1, 1, 256) + 64'($urandom_range(8191)) - 64'd4096;
    end else if (pick < 17) begin
      va = {{25{va[38]}}, va[38:0]};
    end else if (pick == 17) begin
      va = va ^ (64'd1 << (39 + $urandom_range(24)));
    end
    pfq_xlate <= ($urandom_range(4) != 0);
    if ($urandom_range(4) == 0) begin
      // Place a bare line inside the region, or just above 2^40
      va = ($urandom_range(3) == 0) ? {23'd0, 1'b1, va[39:0]}
                                    : {24'd0, pf_base, va[11:0]};
      pfq_xlate <= 1'b0;
    end
    pfq_va   <= va[63:6];
    pfq_priv <= ($urandom_range(5) == 0) ? KDY_PRIV_M : 2'($urandom_range(1));
    pfq_sum  <= 1'($urandom_range(1));
    pfq_mxr  <= 1'($urandom_range(1));
    pfq_asid <= ($urandom_range(7) == 0) ? asid_pool[$urandom_range(3)] : tlb_ref_asid;
  endtask

  // Model the prefetch stages at each edge, then update the reference micro-TLB and the head
  always @(posedge clk) begin
    logic        flush;
    logic [33:0] line;
    int          reason;
    pf_line_t    got;
    pf_line_t    want;
    flush         = sfence || pf_flush;
    pf_ready_draw <= ($urandom_range(99) < pf_ready_pct);
    if (!rst_n) begin
      pf_exp_q.delete();
      tlb_ref.delete();
      tlb_ref_asid = '0;
      pfq_offered <= 1'b0;
    end else begin
      // Take only an offered, enabled head, never in a flush cycle, and always when the
      // address check is idle and the AXI master has room
      if (pfq_take && (!pfq_valid || !pf_en || flush)) $fatal(1, "prefetch take without an enabled head");
      if (pfq_valid && pf_en && !flush && pf_ready && adr_idle && !pfq_take)
        $fatal(1, "prefetch head left waiting while the address check is idle");
      if (pfq_valid && pf_en && !flush && pf_ready && !adr_idle && !pfq_take) n_pf_defer++;
      if (pf_was_flush && !pf_idle) $fatal(1, "prefetch stages not empty after a flush");
      if (pf_exp_q.size() != 0 && pf_idle) $fatal(1, "prefetch idle with a passed line inside");

      // Compare each line the AXI master takes with the oldest expected one
      if (pf_valid && pf_ready) begin
        got = {pf_line, pf_priv};
        if (pf_exp_q.size() == 0) $fatal(1, "prefetch line %h with none expected", pf_line);
        want = pf_exp_q.pop_front();
        if (got != want) begin
          $display("got  line %h priv %0d", pf_line, pf_priv);
          $display("want line %h priv %0d", want.line, want.priv);
          $fatal(1, "prefetch line mismatch");
        end
        n_pf_lines++;
      end

      if (pfq_take) begin
        pf_check(pfq_va, pfq_xlate, pfq_priv, pfq_sum, pfq_mxr, pfq_asid, reason, line);
        n_pf_reason[reason]++;
        n_pf_take++;
        if (!adr_idle) n_pf_take_busy++;
        if (reason == PF_PASS) pf_exp_q.push_back({line, pfq_priv != KDY_PRIV_U});
      end
      if (flush) begin
        if (pf_exp_q.size() != 0) n_pf_flush_drop++;
        pf_exp_q.delete();
      end

      // Empty the micro-TLB on sfence and on a translated instruction of another ASID, fill it
      // from each good walk
      if (sfence) begin
        tlb_ref.delete();
      end else if (seq_adr_valid && adr_idle && iss_bus[KDY_ISS_XLATE]) begin
        if (iss_bus[KDY_ISS_ASID+:16] != tlb_ref_asid) tlb_ref.delete();
        tlb_ref_asid = iss_bus[KDY_ISS_ASID+:16];
      end else if (ptw_rsp_valid && !ptw_rsp_pf && !ptw_rsp_af) begin
        tlb_ref.push_back({ptw_rsp_vpn, ptw_rsp_size, ptw_rsp_ppn,
                           ptw_rsp_r, ptw_rsp_w, ptw_rsp_x, ptw_rsp_u, ptw_rsp_a, ptw_rsp_d});
        if (tlb_ref.size() > 16) void'(tlb_ref.pop_front());
      end

      // Offer the next head after a take, and drop the head on a flush as the queue does
      if (pfq_take || flush || !pfq_valid) begin
        pfq_offered <= ($urandom_range(99) < pf_offer_pct);
        pf_draw();
      end
    end
    pf_was_flush = rst_n && flush;
  end

  // Write the prefetch CSR now and then: flush, and show the new region with the pulse or one
  // cycle after it
  always @(negedge clk) begin
    if (pf_flush) begin
      pf_flush = 1'b0;
      if (pf_region_next) pf_region_now = 1'b1;
    end else if (rst_n && $urandom_range(999) < pf_flush_pct) begin
      pf_flush       = 1'b1;
      pf_region_next = ($urandom_range(1) == 1);
      pf_region_now  = !pf_region_next;
    end
    if (pf_region_now) begin
      pf_region_now = 1'b0;
      pf_region_next = 1'b0;
      pf_en = ($urandom_range(9) != 0);
      case ($urandom_range(3))
        0:       pf_size = 6'd40;
        1:       pf_size = 6'(12 + $urandom_range(28));
        default: pf_size = 6'(28 + $urandom_range(12));
      endcase

      // Centre the region on a page the micro-TLB holds most of the time
      pf_base = 28'($urandom);
      if (tlb_ref.size() != 0 && $urandom_range(3) != 0) pf_base = tlb_ref[$urandom_range(tlb_ref.size() - 1)].ppn;
      if ($urandom_range(3) == 0) pf_base = {4'd0, pf_base[23:0]};
      pf_base = (pf_size == 40) ? 28'd0 : (pf_base >> (pf_size - 12)) << (pf_size - 12);
    end
  end

  // Pick a base near page ends and off the 16- and 64-byte grid
  function automatic logic [63:0] pick_base(input logic xlate, input int eew_bytes,
                                            input int span);
    logic [63:0] base;
    logic [63:0] page;
    int          offset;
    page = {37'd0, 27'($urandom_range(23))} * 64'h0000_0000_0004_1a37 + 64'h0000_0000_0123_4000;
    case ($urandom_range(4))
      0, 4: offset = 4096 - $urandom_range(span + 64);
      1: offset = $urandom_range(4095);
      2: offset = 64 * $urandom_range(63);
      default: offset = 4096 - span + 16 * $urandom_range(4);
    endcase
    if (offset < 0) offset = 0;
    base = ({page[51:0], 12'd0}) + 64'(offset);
    base = base & ~64'(eew_bytes - 1);

    // Move a third of the bases off the element grid, so that an element may straddle a page
    if ($urandom_range(2) == 0) base = base + 64'($urandom_range(7));
    if (xlate) begin
      case ($urandom_range(15))
        0: base = {25'h1ff_ffff, 27'h7ff_ffff, base[11:0]};
        1: base = {25'h000_0000, 27'h7ff_ffff, base[11:0]};
        2: base = base ^ (64'd1 << (40 + $urandom_range(23)));
        3: base = {{25{1'b1}}, base[38:0]};
        4, 5: base = {{26{1'b1}}, base[37:0]};
        default: ;
      endcase
    end else begin
      case ($urandom_range(9))
        0: base = {24'd0, 28'hfff_ffff, base[11:0]};
        1: base = base | (64'd1 << (40 + $urandom_range(23)));
        default: ;
      endcase
    end
    return base;
  endfunction

  localparam logic [63:0] PAGE_B = 64'h0000_0012_3456_8000;

  // Directed accesses, with an unmasked, aligned, untranslated vle32.v at m8 as the first
  localparam int DIR_UNIT = 1;
  localparam int DIR_SEG4 = 2;
  localparam int DIR_SEG3 = 3;
  localparam int DIR_PITCH = 4;
  localparam int DIR_REV = 5;
  localparam int DIR_FIELDS = 6;

  // Issue one instruction and wait for its outcome, or reset part-way through
  task automatic run_insn(input int number, input logic reset_inside, input int directed);
    logic [2:0]  mode;
    logic        store;
    int          eew;
    int          eew_bytes;
    int          vl;
    int          vstart;
    int          evl;
    int          max_bytes;
    logic        vm;
    logic        xlate;
    logic [1:0]  priv;
    logic        sum;
    logic        mxr;
    logic [63:0] base;
    logic [1:0]  size;
    logic [27:0] ppn;
    logic [5:0]  perm;
    logic        pf;
    logic        af;
    int          density;
    int          guard;
    int          fields;
    logic [63:0] stride;
    logic        element;
    logic        indexed;
    int          sew;
    int          index_eew;
    int          vs2;
    int          pattern;
    logic [63:0] value;

    case ($urandom_range(9))
      0, 1, 2, 3: mode = KDY_MEM_UNIT;
      4, 5:       mode = KDY_MEM_FF;
      6, 7:       mode = KDY_MEM_WHOLE;
      default:    mode = KDY_MEM_MASK;
    endcase
    fields  = 1;
    stride  = '0;
    element = 1'b0;
    indexed = 1'b0;
    sew     = 0;
    index_eew = 0;

    // Draw strided accesses and segments in half of the element-mode runs
    if (element_runs && $urandom_range(1) == 1) begin
      element = 1'b1;
      case ($urandom_range(5))
        0, 1:    mode = KDY_MEM_STRIDE;
        2:       mode = KDY_MEM_UNIT;
        3:       mode = KDY_MEM_FF;
        4:       mode = KDY_MEM_IDX_UNO;
        default: mode = KDY_MEM_IDX_ORD;
      endcase
      indexed = (mode == KDY_MEM_IDX_UNO || mode == KDY_MEM_IDX_ORD);
      fields = ((mode != KDY_MEM_STRIDE && !indexed) || $urandom_range(2) == 0) ? 2 + $urandom_range(6) : 1;
    end
    store = (mode != KDY_MEM_FF) && ($urandom_range(1) == 1);
    eew   = (mode == KDY_MEM_MASK) ? 0 : $urandom_range(3);
    eew_bytes = 1 << eew;
    vm    = 1'b1;
    vl    = 0;
    case (mode)
      KDY_MEM_WHOLE: begin
        evl = ((1 << $urandom_range(3)) * 32) >> eew;
        vm  = 1'($urandom_range(1));
        vl  = $urandom_range(256);
      end
      KDY_MEM_MASK: begin
        vl  = $urandom_range(256);
        evl = (vl + 7) >> 3;
      end
      default: begin
        max_bytes = 4 << $urandom_range(6);
        if (max_bytes < eew_bytes) max_bytes = eew_bytes;
        evl = max_bytes >> eew;
        vl  = ($urandom_range(1) == 1) ? evl : $urandom_range(evl);
        evl = vl;
        vm  = 1'($urandom_range(1));
      end
    endcase

    // Keep every field group within eight registers
    if (element) begin
      evl = 256 / (fields * eew_bytes);

      // Take SEW data through an index group of its own EEW, also within eight registers
      if (indexed) begin
        index_eew = eew;
        sew = $urandom_range(3);
        eew = sew;
        eew_bytes = 1 << sew;
        evl = 256 / (fields * eew_bytes);
        if (evl > (256 >> index_eew)) evl = 256 >> index_eew;
      end
      vl  = ($urandom_range(3) == 0) ? evl : $urandom_range(evl);
      evl = vl;
      case ($urandom_range(8))
        0:       stride = '0;
        1:       stride = 64'(fields * eew_bytes * $urandom_range(4));
        2:       stride = -64'(fields * eew_bytes * (1 + $urandom_range(4)));
        3:       stride = 64'(4096 - fields * eew_bytes * $urandom_range(3));
        4:       stride = 64'(eew_bytes) * (64'($urandom_range(2000)) - 64'd1000);
        5:       stride = 64'(eew_bytes * (fields + $urandom_range(8 - fields)));
        6:       stride = -64'(eew_bytes);
        7:       stride = 64'(eew_bytes * (1 + $urandom_range(9)));
        default: stride = 64'(64 * $urandom_range(70));
      endcase
      if ($urandom_range(7) == 0) stride = stride + 64'($urandom_range(1, 7));
    end

    // Fill the index group: ascending, scattered, repeated, page-crossing or wide
    if (indexed) begin
      idx_bytes_per = 1 << index_eew;

      // Size the index group as dispatch does, from the data group that holds vl elements
      s2_cnt = 1;
      while (s2_cnt * 32 < evl * eew_bytes) s2_cnt = s2_cnt * 2;
      s2_cnt = (2 * s2_cnt * idx_bytes_per) / eew_bytes;
      if (s2_cnt < 1) s2_cnt = 1;
      if (s2_cnt > 16) s2_cnt = 16;
      vs2 = (s2_cnt > 2) ? (s2_cnt / 2) * $urandom_range(32 / (s2_cnt / 2) - 1) : $urandom_range(31);
      s2_base = 2 * vs2;
      s2_prog = 0;
      pattern = $urandom_range(5);
      for (int b = 0; b < 256; b++) idx_bytes[b] = 8'($urandom);
      for (int i = 0; i < evl; i++) begin
        case (pattern)
          0:       value = 64'(i * fields * eew_bytes * (1 + $urandom_range(2)));
          5:       value = 64'((i + 3) * fields * eew_bytes);
          1:       value = 64'($urandom_range(16383));
          2:       value = 64'(64 * $urandom_range(3));
          3:       value = 64'(4096 - 64 + 8 * $urandom_range(16));
          default: value = {$urandom, $urandom};
        endcase
        if (pattern != 4 && $urandom_range(4) != 0) value = value & ~64'(eew_bytes - 1);
        for (int b = 0; b < idx_bytes_per; b++) idx_bytes[i * idx_bytes_per + b] = value[8*b+:8];
      end
      for (int k = 0; k < 16; k++) begin
        idx_time[k] = cycle + (($urandom_range(3) == 0) ? $urandom_range(40) : $urandom_range(4));
        idx_ok_seen[k] = 1'b0;
      end
      n_idx_insns++;
    end

    case ($urandom_range(9))
      0, 1, 2, 3, 4, 5: vstart = 0;
      6, 7, 8:          vstart = (evl == 0) ? 0 : $urandom_range(evl - 1);
      default:          vstart = $urandom_range(255);
    endcase

    // Leave vstart past an empty body's index group to the index_vstart runs
    if (indexed && evl == 0 && !index_vstart_runs) vstart = 0;
    density = $urandom_range(4);
    for (int i = 0; i < 256; i++) begin
      case (density)
        0: cur_v0[i] = ($urandom_range(9) == 0);
        1: cur_v0[i] = ($urandom_range(9) != 0);
        2: cur_v0[i] = (i >= 64);
        default: cur_v0[i] = 1'($urandom_range(1));
      endcase
    end

    // Switch ASID now and then, without sfence
    if ($urandom_range(15) == 0) begin
      cur_asid_idx = $urandom_range(3);
      n_flush++;
    end
    xlate = ($urandom_range(4) != 0);
    sum   = 1'($urandom_range(1));
    mxr   = 1'($urandom_range(1));
    base  = pick_base(xlate, eew_bytes, evl * eew_bytes);

    // Choose the privilege that suits the base page most of the time
    walk(asid_pool[cur_asid_idx], base[38:12], size, ppn, perm, pf, af);
    if ($urandom_range(4) != 0) priv = perm[2] ? KDY_PRIV_U : KDY_PRIV_S;
    else priv = ($urandom_range(1) == 1) ? KDY_PRIV_U : KDY_PRIV_S;
    if (!xlate && $urandom_range(1) == 1) priv = KDY_PRIV_M;

    // Replace the draw with an aligned vle32.v at m8 for the latency check
    if (directed != 0) begin
      element = 1'b0;
      indexed = 1'b0;
      fields = 1;
      stride = '0;
      sew    = 0;
      mode   = KDY_MEM_UNIT;
      store  = 1'b0;
      eew    = 2;
      eew_bytes = 4;
      vl     = 64;
      evl    = 64;
      vstart = 0;
      vm     = 1'b1;
      xlate  = 1'b0;
      priv   = KDY_PRIV_S;
      sum    = 1'b1;
      mxr    = 1'b0;
      base   = 64'h0000_0012_3456_7000;
      case (directed)
        DIR_SEG4: begin
          element = 1'b1;
          fields  = 4;
          eew     = 1;
        end
        DIR_SEG3: begin
          element = 1'b1;
          fields  = 3;
          eew     = 0;
        end
        DIR_PITCH: begin
          element = 1'b1;
          mode    = KDY_MEM_STRIDE;
          stride  = 64'd16;
        end
        DIR_REV: begin
          element = 1'b1;
          mode    = KDY_MEM_STRIDE;
          eew     = 3;
          stride  = -64'd8;
          base    = 64'h0000_0012_3456_70f8;
        end
        default: ;
      endcase
      eew_bytes = 1 << eew;
      vl  = (directed == DIR_PITCH) ? 64 : 256 / (fields * eew_bytes);
      evl = vl;

      // Take every field from the directed settings
      if (directed == DIR_FIELDS) begin
        mode      = dir_mode;
        store     = dir_store;
        eew       = dir_eew;
        eew_bytes = 1 << eew;
        vl        = dir_vl;
        evl       = dir_vl;
        vstart    = dir_vstart;
        vm        = dir_vm;
        cur_v0    = dir_v0;
        base      = dir_base;
        stride    = dir_stride;
        fields    = dir_fields;
        element   = dir_element;
        xlate     = 1'b1;
      end
    end

    cur_masked  = !vm && (mode != KDY_MEM_WHOLE);
    cur_store   = store;
    cur_element = element;
    cur_indexed = indexed;
    cur_id      = 4'($urandom);
    if (element)
      model_element(mode, store, eew_bytes, fields, stride, vstart, vl, cur_masked, cur_v0, base, xlate,
                    asid_pool[cur_asid_idx], priv, sum, mxr);
    else
      model(mode, store, eew_bytes, vstart, (mode == KDY_MEM_WHOLE || mode == KDY_MEM_MASK) ? evl : vl,
            cur_masked, cur_v0, base, xlate, asid_pool[cur_asid_idx], priv, sum, mxr);
    if (cur_masked) n_masked = n_masked + 1;

    cur_desc = $sformatf("mode %0d store %0d eew %0d fields %0d stride %h vstart %0d vl %0d evl %0d masked %0d base %h xlate %0d priv %0d sum %0d mxr %0d",
                         mode, store, eew, fields, stride, vstart, vl, evl, cur_masked, base, xlate, priv, sum, mxr);

    // Present the instruction for one cycle only
    iss_bus = 305'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    iss_bus[KDY_ISS_VM]                = vm;
    iss_bus[KDY_ISS_VL+:9]             = 9'(vl);
    iss_bus[KDY_ISS_VSTART+:8]         = 8'(vstart);
    iss_bus[KDY_ISS_SCALAR+:64]        = base;
    iss_bus[KDY_ISS_V0_V]              = cur_masked;
    iss_bus[KDY_ISS_MEM_MODE+:3]       = mode;
    iss_bus[KDY_ISS_MEM_NF+:3]         = (mode == KDY_MEM_WHOLE) ? 3'((evl << eew) / 32 - 1) : 3'(fields - 1);
    iss_bus[KDY_ISS_MEM_EEW+:2]        = 2'(indexed ? index_eew : eew);
    iss_bus[KDY_ISS_SEW+:2]            = 2'(sew);
    iss_bus[KDY_ISS_S2_V]              = indexed;
    iss_bus[KDY_ISS_S2_BASE+:6]        = 6'(s2_base);
    iss_bus[KDY_ISS_S2_CNT+:5]         = 5'(s2_cnt);
    iss_bus[KDY_ISS_RS2+:64]           = stride;
    iss_bus[KDY_ISS_MEM_ST]            = store;
    iss_bus[KDY_ISS_MEM_EVL+:9]        = 9'(evl);
    iss_bus[KDY_ISS_PRIV+:2]           = priv;
    iss_bus[KDY_ISS_SUM]               = sum;
    iss_bus[KDY_ISS_MXR]               = mxr;
    iss_bus[KDY_ISS_XLATE]             = xlate;
    iss_bus[KDY_ISS_ASID+:16]          = asid_pool[cur_asid_idx];
    if (xlate && asid_pool[cur_asid_idx] != held_asid) begin
      held_q.delete();
      held_asid = asid_pool[cur_asid_idx];
    end
    seq_iss_id    = cur_id;
    seq_adr_valid = 1'b1;
    insn_busy     = 1'b1;
    outcome_seen  = 1'b0;
    src_seen      = 1'b0;
    v0_time[0]    = cycle + $urandom_range(12);
    v0_time[1]    = cycle + $urandom_range(12);
    @(negedge clk);
    seq_adr_valid = 1'b0;
    iss_bus       = 305'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    seq_iss_id    = 4'($urandom);

    if (reset_inside) begin
      repeat ($urandom_range(25)) @(negedge clk);
      $display("[%0d] reset in mid-instruction", number);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      insn_busy = 1'b0;
      exp_q.delete();
      rst_n = 1'b1;
      return;
    end

    guard = 0;
    while (!outcome_seen) begin
      @(negedge clk);
      guard++;
      if (guard > (element ? 40000 : 3000)) $fatal(1, "instruction %0d hangs", number);
    end
    insn_busy = 1'b0;
    latency   = guard;
  endtask

  // Run the directed access with a fault forced on its first page (1), its second page (2) or
  // neither (0), and check that the case reaches the outcome it was written for
  task automatic run_case(input string what, input int fault_page, input logic pf, input logic want_fault,
                          input logic want_trim, input int want_elem, input logic [63:0] want_tval);
    int saved_pct;
    int reqs_before;
    saved_pct = fault_pct;
    fault_pct = 0;
    for (int i = 0; i < 4; i++) table_gen[i]++;
    sfence = 1'b1;
    @(negedge clk);
    sfence    = 1'b0;
    force_on  = 1'b1;
    force_vpn = (fault_page == 0) ? '1 : dir_base[38:12] + 27'(fault_page - 1);
    force_pf  = pf;
    reqs_before = n_reqs;
    run_insn(-1, 1'b0, DIR_FIELDS);
    $display("%s: %0d requests, trap %0d, trim %0d, element %0d, tval %h", what, n_reqs - reqs_before,
             exp_fault && !exp_trim, exp_trim, exp_elem, exp_tval);
    if (exp_fault != want_fault || exp_trim != want_trim
        || (want_fault && (exp_elem != 8'(want_elem) || exp_tval != want_tval)))
      $fatal(1, "%s: outcome is not the case under test", what);

    // Leave no forced translation in the tables or the micro-TLB
    force_on = 1'b0;
    for (int i = 0; i < 4; i++) table_gen[i]++;
    sfence = 1'b1;
    @(negedge clk);
    sfence    = 1'b0;
    fault_pct = saved_pct;
  endtask

  // Set up a directed access, unmasked and from element 0
  task automatic set_access(input logic [2:0] mode, input logic store, input int eew, input int vl,
                            input logic [63:0] base);
    dir_mode    = mode;
    dir_store   = store;
    dir_eew     = eew;
    dir_vl      = vl;
    dir_vstart  = 0;
    dir_vm      = 1'b1;
    dir_v0      = '1;
    dir_base    = base;
    dir_stride  = 64'(1 << eew);
    dir_fields  = 1;
    dir_element = (mode == KDY_MEM_STRIDE);
  endtask

  // Allow the walk, address, check and emit stages on top of one cycle per segment
  task automatic check_rate(input string what, input int cycles);
    $display("%s: outcome %0d cycles after issue", what, latency);
    if (latency > cycles + 8) $fatal(1, "%s took %0d cycles, more than %0d", what, latency, cycles + 8);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("insns=%d", num_insns)) num_insns = 4000;
    element_runs = !$test$plusargs("unit_only");
    index_vstart_runs = $test$plusargs("index_vstart");
    void'($urandom(seed));
    table_key = {$urandom, $urandom};
    fault_pct = 6;
    ready_pct = 75;
    for (int i = 0; i < 4; i++) begin
      table_gen[i] = 0;
      asid_pool[i] = 16'($urandom);
    end
    cur_asid_idx  = 0;
    cycle         = 0;
    // Start reset with an edge so that flops from a random start state see it
    rst_n         = 1'b1;
    #1 rst_n      = 1'b0;
    seq_adr_valid = 1'b0;
    seq_iss_id    = 4'd0;
    iss_bus       = '0;
    sfence        = 1'b0;
    vrf_v0        = '0;
    insn_busy     = 1'b0;
    walk_open     = 1'b0;
    walk_delay    = 0;
    cur_masked    = 1'b0;
    v0_final      = 2'b00;
    ptw_rsp_valid = 1'b0;
    {n_reqs, n_traps, n_trims, n_walks, n_empty, n_masked} = '0;
    {n_cross, n_late_fault, n_super, n_flush} = '0;
    {n_elem, n_split, n_merged, n_field_fault} = '0;
    {n_idx_reads, n_idx_insns} = '0;
    {n_pitched, n_rev, n_line_cross, n_row_split} = '0;
    {n_misaligned, n_straddle, n_straddle_piece} = '0;
    {n_straddle_fault_a, n_straddle_fault_b, n_straddle_trim, n_straddle_masked} = '0;
    force_on      = 1'b0;
    force_vpn     = '0;
    force_pf      = 1'b0;
    cur_indexed   = 1'b0;
    s2_base       = 0;
    s2_cnt        = 0;
    s2_prog       = 0;
    idx_gnt_en    = 1'b0;
    idx_bytes_per = 1;
    pf_en         = 1'b1;
    pf_size       = 6'd40;
    pf_base       = '0;
    pf_flush      = 1'b0;
    pf_region_now = 1'b0;
    pf_region_next = 1'b0;
    pf_was_flush  = 1'b0;
    pf_offer_pct  = 70;
    pf_ready_pct  = 70;
    pf_flush_pct  = 5;
    {n_pf_take, n_pf_take_busy, n_pf_defer, n_pf_lines, n_pf_flush_drop} = '0;
    {n_pf_super, n_pf_bare_pass, n_pf_mxr, n_pf_machine} = '0;
    for (int i = 0; i < PF_REASONS; i++) n_pf_reason[i] = 0;
    $display("address check test, seed %0d, %0d instructions%s", seed, num_insns,
             element_runs ? ", strided, indexed and segment accesses included" : "");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Measure an aligned 256-byte load without translation or backpressure
    ready_pct = 100;
    run_insn(-1, 1'b0, DIR_UNIT);
    $display("vle32.v at m8, aligned: outcome %0d cycles after issue", latency);

    // Check that unpitched segments, pitched strides and reversed beats leave at one segment per
    // cycle, with one more cycle for each segment that crosses a line
    run_insn(-1, 1'b0, DIR_SEG4);
    check_rate("vlseg4e16.v, 32 segments", 32);
    run_insn(-1, 1'b0, DIR_SEG3);
    check_rate("vlseg3e8.v, 85 segments, 2 crossing a line", 87);
    run_insn(-1, 1'b0, DIR_PITCH);
    check_rate("vlse32.v with a stride of 16, 64 elements", 64);
    run_insn(-1, 1'b0, DIR_REV);
    check_rate("vlse64.v with a stride of -8, 32 elements", 32);

    // Straddle a page with one element, faulting on either page, masked off and trimmed
    set_access(KDY_MEM_UNIT, 1'b0, 2, 16, PAGE_B - 26);
    run_case("vle32.v, element 6 straddles", 0, 1'b1, 1'b0, 1'b0, 0, 0);
    run_case("vle32.v, element 6 faults on its second page", 2, 1'b1, 1'b1, 1'b0, 6, PAGE_B);
    dir_vstart = 6;
    run_case("vle32.v from element 6, fault on its first page", 1, 1'b0, 1'b1, 1'b0, 6, PAGE_B - 2);
    dir_vstart = 0;
    dir_vm     = 1'b0;
    dir_v0[6]  = 1'b0;
    run_case("vle32.v, straddler masked off, fault on the second page", 2, 1'b1, 1'b1, 1'b0, 7, PAGE_B + 2);
    set_access(KDY_MEM_FF, 1'b0, 2, 16, PAGE_B - 26);
    run_case("vle32ff.v, straddler at element 6 faults on its second page", 2, 1'b1, 1'b1, 1'b1, 6, PAGE_B);
    set_access(KDY_MEM_FF, 1'b0, 2, 16, PAGE_B - 2);
    run_case("vle32ff.v, element 0 faults on its second page", 2, 1'b1, 1'b1, 1'b0, 0, PAGE_B);
    set_access(KDY_MEM_UNIT, 1'b1, 3, 32, PAGE_B - 165);
    run_case("vse64.v, element 20 straddles with 5 bytes in the first page", 0, 1'b1, 1'b0, 1'b0, 0, 0);
    run_case("vse64.v, element 20 faults on its second page", 2, 1'b0, 1'b1, 1'b0, 20, PAGE_B);
    set_access(KDY_MEM_UNIT, 1'b0, 1, 1, PAGE_B - 1);
    run_case("vle16.v, a lone straddler", 0, 1'b1, 1'b0, 1'b0, 0, 0);
    run_case("vle16.v, a lone straddler faults on its second page", 2, 1'b1, 1'b1, 1'b0, 0, PAGE_B);
    run_case("vle16.v, a lone straddler faults on its first page", 1, 1'b1, 1'b1, 1'b0, 0, PAGE_B - 1);
    set_access(KDY_MEM_WHOLE, 1'b0, 3, 4, PAGE_B - 13);
    run_case("vl1re64.v, element 1 straddles", 0, 1'b1, 1'b0, 1'b0, 0, 0);
    set_access(KDY_MEM_STRIDE, 1'b0, 2, 4, PAGE_B - 2);
    dir_stride = 64'd8;
    run_case("vlse32.v, element 0 faults on its second page", 2, 1'b1, 1'b1, 1'b0, 0, PAGE_B);
    set_access(KDY_MEM_UNIT, 1'b0, 1, 8, PAGE_B - 7);
    dir_element = 1'b1;
    dir_fields  = 3;
    run_case("vlseg3e16.v, segment 1 straddles", 0, 1'b1, 1'b0, 1'b0, 0, 0);
    run_case("vlseg3e16.v, segment 1 faults on its second page", 2, 1'b1, 1'b1, 1'b0, 1, PAGE_B);
    set_access(KDY_MEM_STRIDE, 1'b0, 2, 8, PAGE_B + 1);
    dir_stride = -64'd4;
    run_case("vlse32.v with a stride of -4 off the element grid", 0, 1'b1, 1'b0, 1'b0, 0, 0);
    if (exp_rev) $fatal(1, "a base off the element grid must not reverse");
    set_access(KDY_MEM_STRIDE, 1'b1, 1, 32, PAGE_B - 4093);
    dir_stride = 64'd6;
    run_case("vsse16.v with a stride of 6 off the element grid", 0, 1'b1, 1'b0, 1'b0, 0, 0);

    for (int n = 0; n < num_insns; n++) begin
      // Vary fault rate and backpressure by phase, and flush because the tables change
      if (n % 500 == 0) begin
        fault_pct = (n % 1000 == 0) ? 2 : 12;
        for (int i = 0; i < 4; i++) table_gen[i]++;
        sfence = 1'b1;
        @(negedge clk);
        sfence = 1'b0;
        ready_pct = 40 + $urandom_range(60);
        $display("[%0d] phase: fault rate %0d%%, ready %0d%%", n, fault_pct, ready_pct);
      end

      // Reset while idle now and then, and issue in the first cycle after it
      if (n % 997 == 100) begin
        $display("[%0d] reset while idle", n);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end

      // Change the current tables and flush with sfence
      if (n % 997 != 100 && n % 997 != 501 && $urandom_range(40) == 0) begin
        table_gen[cur_asid_idx]++;
        sfence = 1'b1;
        n_flush++;
        @(negedge clk);
        sfence = 1'b0;
      end

      if (!adr_idle) $fatal(1, "unit not idle between instructions");
      run_insn(n, (n % 997) == 500, 1'b0);
      if (n % 997 != 500) repeat ($urandom_range(2)) @(negedge clk);
      if (n % 1000 == 999)
        $display("[%0d] %0d requests, %0d empty, %0d traps, %0d trims, %0d walks, %0d masked",
                 n + 1, n_reqs, n_empty, n_traps, n_trims, n_walks, n_masked);
    end

    $display("requests %0d, empty %0d, traps %0d, trims %0d, walks %0d, masked %0d",
             n_reqs, n_empty, n_traps, n_trims, n_walks, n_masked);
    $display("page crossings %0d, faults after lines %0d, superpage walks %0d, flushes %0d",
             n_cross, n_late_fault, n_super, n_flush);
    $display("misaligned elements %0d, straddlers %0d, straddler pieces %0d",
             n_misaligned, n_straddle, n_straddle_piece);
    $display("straddler faults on the first page %0d, on the second page %0d, trims %0d, behind a masked straddler %0d",
             n_straddle_fault_a, n_straddle_fault_b, n_straddle_trim, n_straddle_masked);
    if (n_traps == 0 || n_trims == 0 || n_walks == 0 || n_empty == 0 || n_cross == 0
        || n_late_fault == 0 || n_super == 0 || n_flush == 0 || n_misaligned == 0 || n_straddle == 0
        || n_straddle_piece == 0 || n_straddle_fault_a == 0 || n_straddle_fault_b == 0
        || n_straddle_trim == 0 || n_straddle_masked == 0)
      $fatal(1, "random mix missed a case");
    if (element_runs) begin
      $display("element requests %0d, merged pieces %0d, segments split by a page %0d, faults at a later field %0d",
               n_elem, n_merged, n_split, n_field_fault);
      $display("indexed accesses %0d, index EG reads %0d", n_idx_insns, n_idx_reads);
      $display("pitched accesses %0d, reversed accesses %0d, segments crossing a line %0d, rows splitting a line %0d",
               n_pitched, n_rev, n_line_cross, n_row_split);
      if (n_elem == 0 || n_split == 0 || n_field_fault == 0 || n_idx_reads == 0 || n_merged == 0
          || n_pitched == 0 || n_rev == 0 || n_line_cross == 0 || n_row_split == 0)
        $fatal(1, "element mix missed a case");
    end

    // Stop the prefetch head and let every passed line leave
    pf_offer_pct = 0;
    pf_flush_pct = 0;
    pf_ready_pct = 100;
    repeat (6) @(negedge clk);
    if (!pf_idle || pf_exp_q.size() != 0) $fatal(1, "prefetch lines left in the address check");
    $display("prefetch lookups %0d, %0d beside an instruction, %0d deferred by the walk, %0d lines passed",
             n_pf_take, n_pf_take_busy, n_pf_defer, n_pf_lines);
    $display("prefetch drops: canonical %0d, ASID %0d, miss %0d, user %0d, read %0d, accessed %0d, above 2^40 %0d, region %0d",
             n_pf_reason[PF_CANON], n_pf_reason[PF_ASID], n_pf_reason[PF_MISS], n_pf_reason[PF_USER],
             n_pf_reason[PF_READ], n_pf_reason[PF_ACCESSED], n_pf_reason[PF_HIGH], n_pf_reason[PF_REGION]);
    $display("prefetch passes: superpage %0d, untranslated %0d, execute-only with MXR %0d, machine mode %0d; flushes with lines inside %0d",
             n_pf_super, n_pf_bare_pass, n_pf_mxr, n_pf_machine, n_pf_flush_drop);
    for (int i = 0; i < PF_REASONS; i++) begin
      if (n_pf_reason[i] == 0) $fatal(1, "prefetch mix missed outcome %0d", i);
    end
    if (n_pf_take_busy == 0 || n_pf_defer == 0 || n_pf_lines == 0 || n_pf_flush_drop == 0 || n_pf_super == 0
        || n_pf_bare_pass == 0 || n_pf_mxr == 0 || n_pf_machine == 0)
      $fatal(1, "prefetch mix missed a case");
    $display("%0d cycles", cycle);
    $display("PASS tb_adr seed %0d", seed);
    $finish;
  end

endmodule
