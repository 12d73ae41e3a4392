// =============================================================================
// dtq_tb_top.sv : top-level testbench of dtq_top
// =============================================================================

`timescale 1ns / 1ps

module dtq_tb_top;
  import dtq_pkg::*;
  import dtq_tb_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int MaxImageWords = 16384;
  localparam int ScalarMethods[3] = '{MethodDz, MethodRdoq, MethodSdh};

  logic clk;

  dtq_tb_if tb_if (.clk(clk));

  initial begin
    clk = 0;
    forever #HalfPeriod clk = ~clk;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  dtq_top dut (
      .clk_i          (clk),
      .rst_ni         (tb_if.rst_n),
      .desc_valid_i   (tb_if.desc_valid),
      .desc_ready_o   (tb_if.desc_ready),
      .desc_i         (tb_if.desc),
      .cancel_valid_i (tb_if.cancel_valid),
      .cancel_ready_o (tb_if.cancel_ready),
      .cancel_tag_i   (tb_if.cancel_tag),
      .coef_tvalid_i  (tb_if.coef_tvalid),
      .coef_tready_o  (tb_if.coef_tready),
      .coef_tdata_i   (tb_if.coef_tdata),
      .coef_tid_i     (tb_if.coef_tid),
      .coef_tlast_i   (tb_if.coef_tlast),
      .coef_tuser_i   (tb_if.coef_tuser),
      .lvl_tvalid_o   (tb_if.lvl_tvalid),
      .lvl_tready_i   (tb_if.lvl_tready),
      .lvl_tdata_o    (tb_if.lvl_tdata),
      .lvl_tid_o      (tb_if.lvl_tid),
      .lvl_tlast_o    (tb_if.lvl_tlast),
      .rec_tvalid_o   (tb_if.rec_tvalid),
      .rec_tready_i   (tb_if.rec_tready),
      .rec_tdata_o    (tb_if.rec_tdata),
      .rec_tid_o      (tb_if.rec_tid),
      .rec_tlast_o    (tb_if.rec_tlast),
      .met_tvalid_o   (tb_if.met_tvalid),
      .met_tready_i   (tb_if.met_tready),
      .met_tdata_o    (tb_if.met_tdata),
      .met_tid_o      (tb_if.met_tid),
      .met_tlast_o    (tb_if.met_tlast),
      .psel_i         (tb_if.psel),
      .penable_i      (tb_if.penable),
      .pwrite_i       (tb_if.pwrite),
      .paddr_i        (tb_if.paddr),
      .pwdata_i       (tb_if.pwdata),
      .pstrb_i        (tb_if.pstrb),
      .pprot_i        (tb_if.pprot),
      .pready_o       (tb_if.pready),
      .prdata_o       (tb_if.prdata),
      .pslverr_o      (tb_if.pslverr),
      .m_axi_arvalid_o(tb_if.arvalid),
      .m_axi_arready_i(tb_if.arready),
      .m_axi_araddr_o (tb_if.araddr),
      .m_axi_arlen_o  (tb_if.arlen),
      .m_axi_arsize_o (tb_if.arsize),
      .m_axi_arburst_o(tb_if.arburst),
      .m_axi_arid_o   (tb_if.arid),
      .m_axi_arcache_o(tb_if.arcache),
      .m_axi_arprot_o (tb_if.arprot),
      .m_axi_rvalid_i (tb_if.rvalid),
      .m_axi_rready_o (tb_if.rready),
      .m_axi_rdata_i  (tb_if.rdata),
      .m_axi_rresp_i  (tb_if.rresp),
      .m_axi_rlast_i  (tb_if.rlast),
      .m_axi_rid_i    (tb_if.rid),
      .irq_o          (tb_if.irq)
  );

  // ===========================================================================
  // Port assertions
  // ===========================================================================
  int unsigned since_reset;

  always @(posedge clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) since_reset <= 0;
    else if (since_reset < 8) since_reset <= since_reset + 1;
  end

  wire in_reset_window = !tb_if.rst_n || since_reset < 3;
  wire [8:0] handshake_outputs = {
    tb_if.desc_ready,
    tb_if.cancel_ready,
    tb_if.coef_tready,
    tb_if.pready,
    tb_if.rready,
    tb_if.lvl_tvalid,
    tb_if.rec_tvalid,
    tb_if.met_tvalid,
    tb_if.arvalid
  };

  // Nothing offered or accepted in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk) in_reset_window |-> (handshake_outputs == '0 && !tb_if.irq))
  else
    dtq_tb_log::error($sformatf(
                      "output handshake %b or irq high in the reset window", handshake_outputs));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n) !$isunknown(handshake_outputs))
  else dtq_tb_log::error("handshake output unknown");

  a_lvl_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
      (tb_if.lvl_tvalid && !tb_if.lvl_tready) |=>
      (tb_if.lvl_tvalid && $stable(
      {tb_if.lvl_tdata, tb_if.lvl_tid, tb_if.lvl_tlast}
  )))
  else dtq_tb_log::error("level stream dropped or changed a beat before TREADY");

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
      (tb_if.rec_tvalid && !tb_if.rec_tready) |=>
      (tb_if.rec_tvalid && $stable(
      {tb_if.rec_tdata, tb_if.rec_tid, tb_if.rec_tlast}
  )))
  else dtq_tb_log::error("reconstruction stream dropped or changed a beat before TREADY");

  a_met_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
      (tb_if.met_tvalid && !tb_if.met_tready) |=>
      (tb_if.met_tvalid && $stable(
      {tb_if.met_tdata, tb_if.met_tid, tb_if.met_tlast}
  )))
  else dtq_tb_log::error("metric stream dropped or changed a beat before TREADY");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
      (tb_if.arvalid && !tb_if.arready) |=>
      (tb_if.arvalid && $stable(
      {tb_if.araddr, tb_if.arlen, tb_if.arsize, tb_if.arburst}
  )))
  else dtq_tb_log::error("AXI read address dropped or changed before ARREADY");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
      tb_if.arvalid |-> (tb_if.arcache == 4'b0010 && tb_if.arprot == 3'b010 && tb_if.arlen < 16))
  else dtq_tb_log::error("AXI read address with wrong ARCACHE, ARPROT or ARLEN");

  a_apb_ready_known :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
      (tb_if.psel && tb_if.penable) |-> !$isunknown(
      {tb_if.pready, tb_if.pslverr}
  ))
  else dtq_tb_log::error("APB response unknown");

  // Nothing is offered after a reset before a descriptor or a LOAD issued after it
  bit job_since_reset;
  bit load_since_reset;

  always @(posedge clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) begin
      job_since_reset  <= 0;
      load_since_reset <= 0;
    end else begin
      if (tb_if.desc_valid && tb_if.desc_ready) job_since_reset <= 1;
      if (tb_if.psel && tb_if.penable && tb_if.pready && tb_if.pwrite &&
          tb_if.paddr[ApbAddrW-1:2] == RegLoadCmd[ApbAddrW-1:2] && tb_if.pwdata[31])
        load_since_reset <= 1;
    end
  end

  a_no_output_before_job :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
      !job_since_reset |-> !(tb_if.lvl_tvalid || tb_if.rec_tvalid || tb_if.met_tvalid))
  else dtq_tb_log::error("output TVALID after a reset before any descriptor was accepted");

  a_no_read_before_load :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n) !load_since_reset |-> !tb_if.arvalid)
  else dtq_tb_log::error("ARVALID after a reset before any LOAD command");

  c_lvl_stall :
  cover property (@(posedge clk) disable iff (!tb_if.rst_n) tb_if.lvl_tvalid && !tb_if.lvl_tready);
  c_met_stall :
  cover property (@(posedge clk) disable iff (!tb_if.rst_n) tb_if.met_tvalid && !tb_if.met_tready);
  c_cancel_meets_valid :
  cover property (@(posedge clk) disable iff (!tb_if.rst_n)
      tb_if.cancel_valid && tb_if.cancel_ready && tb_if.met_tvalid &&
      tb_if.met_tid == tb_if.cancel_tag);
  c_axi_error :
  cover property (@(posedge clk) disable iff (!tb_if.rst_n)
      tb_if.rvalid && tb_if.rready && tb_if.rresp != 2'b00);

  // ===========================================================================
  // Test environment
  // ===========================================================================
  dtq_tb_env env;
  int unsigned image_b10[MaxImageWords];
  int unsigned image_b8[MaxImageWords];
  int unsigned image_lists[MaxImageWords];
  bit lists_present;
  string test_name;
  int seed;
  longint max_cycles;
  bit max_cycles_given;
  string case_dir;
  bit scalar_only;

  // Image of a set, copied from a generated file and given its set id. Bit
  // depth 8 and 10 select the flat images, and 11 the 10-bit image with lists.
  function automatic dtq_tb_tables make_set(int set_id, int bit_depth);
    dtq_tb_tables t = new();
    int words;
    case (bit_depth)
      8: begin
        words  = int'(image_b8[2]) / 4;
        t.path = {case_dir, "/table_image_b8.hex"};
      end
      11: begin
        words  = int'(image_lists[2]) / 4;
        t.path = {case_dir, "/table_image_b10_lists.hex"};
      end
      default: begin
        words  = int'(image_b10[2]) / 4;
        t.path = {case_dir, "/table_image_b10.hex"};
      end
    endcase
    t.words = new[words];
    for (int i = 0; i < words; i++)
      t.words[i] = (bit_depth == 8) ? image_b8[i] :
          (bit_depth == 11) ? image_lists[i] : image_b10[i];
    t.words[1] = (t.words[1] & ~32'hF00) | (32'(set_id) << 8);
    if (!t.parse()) dtq_tb_log::error("generated table image does not parse");
    t.set_id = set_id;
    return t;
  endfunction

  // Image with other slice parameters (chroma QP offsets, transform-skip minimum QP)
  function automatic dtq_tb_tables make_set_params(int set_id, int bit_depth, int cb_offset,
                                                   int cr_offset, int ts_min_qp);
    dtq_tb_tables t = make_set(set_id, bit_depth);
    t.words[9]  = 32'(cb_offset) & 32'h1F;
    t.words[10] = 32'(cr_offset) & 32'h1F;
    t.words[11] = 32'(ts_min_qp) & 32'h7F;
    t.path = "";
    if (!t.parse()) dtq_tb_log::error("patched table image does not parse");
    return t;
  endfunction

  function automatic int bit_depth_of(int set_id);
    if (env.sb.sets[set_id] != null) return env.sb.sets[set_id].bit_depth;
    return 10;
  endfunction

  function automatic dtq_tb_job new_job(
      dtq_tb_profile_e profile, int log2w, int log2h, int comp, int qp, int method, bit ts = 0,
      bit intra = 1, int scaling_id = 31, bit slice_start = 0, int set_id = 1, int tag = -1);
    logic [TagW-1:0] t = (tag < 0) ? env.new_tag() : TagW'(tag);
    dtq_tb_job job;

    // Scalar variants: DQ becomes DZ, RDOQ or SDH by tag, and nothing is transform skip
    if (scalar_only) begin
      if (method == MethodDq) method = ScalarMethods[int'(t)%3];
      ts = 0;
    end

    job = new(
        make_desc(t, log2w, log2h, comp, qp, intra, ts, scaling_id, method, slice_start, set_id));
    fill_coefs(job, profile, bit_depth_of(set_id));
    return job;
  endfunction

  function automatic dtq_tb_job issue(dtq_tb_profile_e profile, int log2w, int log2h, int comp,
                                      int qp, int method, bit ts = 0, bit intra = 1,
                                      int scaling_id = 31, bit slice_start = 0, int set_id = 1);
    dtq_tb_job job = new_job(
        profile, log2w, log2h, comp, qp, method, ts, intra, scaling_id, slice_start, set_id
    );
    env.issuer.push(job);
    return job;
  endfunction

  // Random legal job of a set
  function automatic dtq_tb_job random_job(int set_id, int qp_low = 22, int qp_high = 42);
    int comp = ($urandom_range(99) < 60) ? 0 : $urandom_range(2, 1);
    bit ts = $urandom_range(99) < 10;
    int limit = (comp != 0 || ts) ? 5 : 6;
    int log2w = $urandom_range(limit, 2);
    int log2h = $urandom_range(limit, 2);
    int method = $urandom_range(3);
    dtq_tb_profile_e profile = ($urandom_range(1) == 1) ? ProfileDense : ProfileRandom;
    return issue(
        profile,
        log2w,
        log2h,
        comp,
        $urandom_range(
            qp_high, qp_low
        ),
        method,
        ts,
        1'($urandom_range(
            1
        )),
        31,
        0,
        set_id
    );
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Reset, then load set 1 (10 bits) and bind it with a first slice start
  task automatic bring_up(int set_id = 1, int bit_depth = 10);
    int result;
    env.reset(8);
    wait_cycles(4);
    env.load(make_set(set_id, bit_depth), set_id, result);
    if (result != LoadOk)
      dtq_tb_log::error($sformatf("LOAD of set %0d gave result %0d", set_id, result));
  endtask

  // Set 1 active in bank 1, then a second set loaded into bank 0
  task automatic bring_up_pair(dtq_tb_tables second, int second_id);
    int result;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodRdoq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.load(second, second_id, result);
    if (result != LoadOk)
      dtq_tb_log::error($sformatf("LOAD of set %0d gave result %0d", second_id, result));
  endtask

  task automatic expect_reg(logic [ApbAddrW-1:0] addr, logic [31:0] mask, logic [31:0] value,
                            string what);
    logic [31:0] data;
    env.apb.read(addr, data);
    if ((data & mask) !== (value & mask))
      dtq_tb_log::error($sformatf(
                        "%s: register 0x%03x reads 0x%08x, expected 0x%08x under mask 0x%08x",
                        what,
                        addr,
                        data,
                        value,
                        mask
                        ));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_smoke();
    dtq_tb_job job;
    int result;
    env.reset(8);
    wait_cycles(4);
    expect_reg(RegId, 32'hFFFF_FFFF, IdValue, "ID");
    env.load(make_set(1, 10), 1, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 1 gave result %0d", result));
    job = issue(ProfileRandom, 3, 3, 0, 32, MethodDz, 0, 1, 31, 1, 1);
    env.wait_idle(20000);
  endtask

  task automatic test_reg_access();
    logic [31:0] data;
    bit slverr;
    env.reset(8);
    wait_cycles(4);
    expect_reg(RegId, 32'hFFFF_FFFF, IdValue, "ID");
    expect_reg(RegVersion, 32'h00FF_FFFF, 32'h0001_0001, "VERSION");
    expect_reg(RegDzOffset, 32'h01FF_01FF, {7'd0, 9'd85, 7'd0, 9'd171}, "DZ_OFFSET reset");
    expect_reg(RegStatus, 32'hFFFF_FFFF, 32'h0, "STATUS reset");
    expect_reg(RegImageInfo, 32'hFFFF_FFFF, {8'd64, 8'(RateRowBeats), 16'(RateRowW)}, "IMAGE_INFO");
    env.apb.write(RegDzOffset, {7'd0, 9'd300, 7'd0, 9'd100});
    expect_reg(RegDzOffset, 32'h01FF_01FF, {7'd0, 9'd256, 7'd0, 9'd100}, "DZ_OFFSET clamp");
    env.apb.write(RegIrqEnable, 32'h1F);
    expect_reg(RegIrqEnable, 32'h1F, 32'h1F, "IRQ_ENABLE");
    env.apb.access(0, 12'hFF0, 32'h0, data, slverr);
    if (!slverr || data != 0) dtq_tb_log::error("unmapped read gave no PSLVERR or nonzero data");
    env.apb.access(1, 12'hFF0, 32'h1234, data, slverr);
    if (!slverr) dtq_tb_log::error("unmapped write gave no PSLVERR");
    env.apb.write(RegId, 32'h0);
    expect_reg(RegId, 32'hFFFF_FFFF, IdValue, "ID after write");
  endtask

  // APB access and a descriptor presented from the first cycle after reset
  task automatic test_access_after_reset();
    logic [31:0] data;
    bit slverr;
    dtq_tb_job job;
    int result;
    longint released;
    @(negedge clk);
    tb_if.rst_n = 0;
    env.issuer.flush();
    env.sb.flush();
    wait_cycles(5);
    job = new_job(ProfileDense, 2, 2, 0, 30, MethodRdoq, 0, 1, 31, 1, 1);
    env.issuer.push(job);
    tb_if.rst_n = 1;
    released = longint'(tb_if.cycle);
    env.apb.access(0, RegId, 32'h0, data, slverr);
    if (data != IdValue || slverr)
      dtq_tb_log::error($sformatf("ID read in the first cycle after reset gave 0x%08x", data));
    env.load(make_set(1, 10), 1, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD gave result %0d", result));
    env.wait_idle(40000);
    if (job.accept_cycle >= 0 && job.accept_cycle < released + 2)
      dtq_tb_log::error(
          $sformatf(
          "descriptor accepted at cycle %0d, reset released at %0d", job.accept_cycle, released));
  endtask

  task automatic test_dz_offsets();
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    for (int i = 0; i < 6; i++)
      void'(issue(ProfileRandom, 2 + i % 3, 4 - i % 3, i % 3, 27, MethodDz, 0, i[0]));
    env.wait_idle(50000);
    env.apb.write(RegDzOffset, {7'd0, 9'd40, 7'd0, 9'd256});
    dtq_tb_model::set_dz(256, 40);
    for (int i = 0; i < 6; i++) void'(issue(ProfileRandom, 3, 3, 0, 27, MethodDz, 0, i[0]));
    env.wait_idle(50000);
  endtask

  task automatic test_methods_random();
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodRdoq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 60; i++) void'(random_job(1));
    env.wait_idle(400000);
  endtask

  task automatic test_random_backpressure();
    bring_up();
    env.set_ready(ReadyRandom, 30);
    env.src.gap_percent = 30;
    env.issuer.gap_percent = 30;
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodRdoq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 40; i++) void'(random_job(1));
    env.wait_idle(600000);
  endtask

  task automatic test_sizes_all();
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    for (int w = 2; w <= 6; w++)
      for (int h = 2; h <= 6; h++) begin
        void'(issue(ProfileRandom, w, h, 0, 32, (w + h) % 2 ? MethodDq : MethodRdoq));
        if (w <= 5 && h <= 5) void'(issue(ProfileRandom, w, h, 1 + (w + h) % 2, 32, MethodSdh));
      end
    env.wait_idle(600000);
  endtask

  task automatic test_ts_sizes();
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodRdoq, 1, 1, 31, 1, 1));
    for (int w = 2; w <= 5; w++)
      for (int h = 2; h <= 5; h++)
        void'(issue(ProfileRandom, w, h, (w * h) % 3, 30, (w + h) % 4, 1));
    env.wait_idle(400000);
  endtask

  // ===========================================================================
  // Transform-skip tests
  // ===========================================================================
  // Every transform-skip size, luma and chroma, 8 and 10 bits, every method.
  // The two sets alternate by slice, so each swap finds jobs of the other set
  // still in the lanes.
  task automatic test_ts_sizes_all();
    bring_up_pair(make_set(2, 8), 2);
    env.set_ready(ReadyRandom, 55);
    env.src.gap_percent = 15;
    env.issuer.gap_percent = 15;
    for (int slice = 0; slice < 4; slice++) begin
      int set_id = 1 + slice % 2;
      int comp = (slice < 2) ? 0 : 1 + slice % 2;
      bit first = 1;
      for (int w = 2; w <= 5; w++)
        for (int h = 2; h <= 5; h++)
          for (int m = 0; m < 4; m++) begin
            dtq_tb_profile_e profile = ((w + h + m) % 2 == 0) ? ProfileDense : ProfileRandom;
            void'(issue(profile, w, h, (comp == 0) ? 0 : 1 + (w + m) % 2,
                        $urandom_range(42, 22), m, 1, 1'((w + h) % 2), 31, first, set_id));
            first = 0;
          end
    end
    env.wait_idle(900000);
  endtask

  // Smallest QP of a component whose qP before the transform-skip clamp reaches
  // a target, so that chroma jobs meet the minimum through the chroma table
  function automatic int qp_reaching(dtq_tb_tables t, int comp, int target);
    int low = -6 * (t.bit_depth - 8);
    for (int qp = low; qp <= 63; qp++) begin
      dtq_desc_t d = make_desc(0, 2, 2, comp, qp, 1, 0, 31, MethodRdoq, 0, 0);
      if (dtq_tb_decoder::job_qp(t, d) >= target) return qp;
    end
    return 63;
  endfunction

  // Transform-skip QP at and around the minimum, at the range ends, with and
  // without chroma QP offsets, at 10 and 8 bits
  task automatic test_ts_qp();
    int result;
    int sizes[5][2] = '{'{2, 2}, '{3, 3}, '{2, 4}, '{4, 3}, '{5, 5}};
    dtq_tb_tables tables[3];
    int set_ids[3] = '{1, 3, 2};
    int n = 0;
    tables[1] = make_set_params(3, 10, 5, -7, 16);
    tables[2] = make_set(2, 8);
    bring_up_pair(tables[1], 3);
    tables[0] = env.sb.sets[1];
    env.set_ready(ReadyRandom, 65);
    for (int s = 0; s < 3; s++) begin
      dtq_tb_tables t = tables[s];
      int low = -6 * (t.bit_depth - 8);

      // The 8-bit set goes into the bank that set 1 leaves
      if (s == 2) begin
        env.wait_idle(300000);
        env.load(t, set_ids[s], result);
        if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 2 gave %0d", result));
      end
      for (int comp = 0; comp < 3; comp++) begin
        int at_min = qp_reaching(t, comp, t.ts_min_qp);
        int qps[6] = '{low, at_min - 1, at_min, at_min + 1, 62, 63};
        foreach (qps[q]) begin
          int qp = (qps[q] < low) ? low : (qps[q] > 63) ? 63 : qps[q];
          for (int m = 0; m < 4; m++) begin
            dtq_tb_profile_e profile = (qp == low && m == 1) ? ProfileLarge :
                (m == 2) ? ProfileRandom : ProfileDense;
            void'(issue(profile, sizes[n%5][0], sizes[n%5][1], comp, qp, m, 1, 1'(n % 2), 31,
                        (comp == 0 && q == 0 && m == 0), set_ids[s]));
            n++;
          end
        end
      end
      $display("NOTE: set %0d, %0d bits, offsets %0d and %0d, transform-skip minimum qP %0d",
               set_ids[s], t.bit_depth, t.cb_offset, t.cr_offset, t.ts_min_qp);
    end
    env.wait_idle(400000);
  endtask

  // Transform-skip block with one nonzero coefficient in a chosen CG, or with
  // a run of leading CGs at zero, so that the inferred group flag of the last
  // CG and the zero-out of the others both run
  function automatic dtq_tb_job ts_pattern_job(int log2w, int log2h, int comp, int method,
                                               int pattern, int set_id, bit slice_start);
    dtq_tb_job job = new_job(ProfileZero, log2w, log2h, comp, 30, method, 1, 1'(pattern % 2),
                             31, slice_start, set_id);
    int bit_depth = bit_depth_of(set_id);
    real step = step_of(job.desc, bit_depth);
    int order[$];
    int cgs = job.tiles;
    int zero_cgs;
    scan_order(job.width, job.height, order);
    case (pattern)
      // Only nonzero coefficient in the last CG, at a random position
      0: begin
        real magnitude = 1.2 + real'($urandom_range(200)) / 100.0;
        job.coef[order[16*(cgs-1)+$urandom_range(15)]] = clamp16(magnitude * step);
      end
      // Same, negative, in the last position of the region
      1: job.coef[order[16*cgs-1]] = clamp16(-2.0 * step);
      // Leading CGs all zero, the rest random
      2, 3: begin
        zero_cgs = (pattern == 2) ? (cgs + 1) / 2 : cgs - 1;
        fill_coefs(job, ProfileRandom, bit_depth);
        for (int k = 0; k < 16 * zero_cgs; k++) job.coef[order[k]] = 0;
      end
      // Sub-threshold values before the last CG, one coefficient in it
      4: begin
        for (int k = 0; k < 16 * (cgs - 1); k++)
        job.coef[order[k]] = clamp16(real'($urandom_range(30)) / 100.0 * step);
        job.coef[order[16*(cgs-1)+$urandom_range(15)]] = clamp16(1.6 * step);
      end
      // Only the first CG coded
      5: begin
        for (int k = 0; k < 16; k++)
        job.coef[order[k]] = clamp16(real'($urandom_range(250)) / 100.0 * step);
      end
      // All zero
      default: ;
    endcase
    return job;
  endfunction

  task automatic test_ts_last_cg();
    int n = 0;
    bring_up_pair(make_set(2, 8), 2);
    env.set_ready(ReadyRandom, 50);
    for (int set_id = 1; set_id <= 2; set_id++) begin
      bit first = 1;
      for (int w = 2; w <= 5; w++)
        for (int h = 2; h <= 5; h++)
          for (int pattern = 0; pattern < 7; pattern++) begin
            env.issuer.push(ts_pattern_job(w, h, (n % 3 == 2) ? 1 + n % 2 : 0, n % 4, pattern,
                                           set_id, first));
            first = 0;
            n++;
          end
    end
    env.wait_idle(600000);
  endtask

  // Cancel a transform-skip job at a given cycle after its first input beat
  task automatic cancel_at(dtq_tb_job job, int offset);
    while (job.first_coef_cycle < 0) @(negedge clk);
    while (longint'(tb_if.cycle) < job.first_coef_cycle + offset) @(negedge clk);
    env.issuer.cancel(job.desc.tag, job, 0, 0);
  endtask

  // Transform-skip jobs cancelled in their loop and in traceback, with DQ jobs
  // in the other slot of the same lane. A stalled job ahead keeps every later
  // job uncommitted, so each cancel must be honoured.
  task automatic test_ts_cancel();
    dtq_tb_job jobs[$];
    dtq_tb_job loop_victim;
    dtq_tb_job traceback_victim;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    for (int round = 0; round < 4; round++) begin
      env.set_ready(ReadyStall);
      void'(issue(ProfileDense, 2, 2, 0, 30, MethodRdoq));

      // Six transform-skip jobs then six DQ jobs, or the two alternating, so
      // that some lane holds one of each whichever slot order dispatch uses
      jobs = {};
      for (int i = 0; i < 12; i++) begin
        bit ts = round[0] ? (i % 2 == 0) : (i < 6);
        jobs.push_back(issue(ProfileDense, 5, ts ? 5 - i % 2 : 5, i % 3 == 2, 28 + i % 5,
                             ts ? i % 4 : MethodDq, ts));
      end
      // Block, dispatch, then two cycles per position in the loop and four
      // positions per cycle in traceback
      loop_victim = jobs[round[0] ? 2 : 1];
      traceback_victim = jobs[round[0] ? 4 : 3];
      fork
        cancel_at(loop_victim, loop_victim.tiles + 25 + 2 * loop_victim.count * (round + 1) / 5);
        cancel_at(traceback_victim, traceback_victim.tiles + 25 + 2 * traceback_victim.count +
                  traceback_victim.count / 4 * (round + 1) / 5);
      join
      wait_cycles(400);
      env.set_ready(ReadyRandom, 60);
      env.wait_idle(300000);
      if (!loop_victim.cancel_sent || !traceback_victim.cancel_sent)
        dtq_tb_log::error("cancel of a transform-skip job not sent");
    end
  endtask

  // Table swap while lanes hold transform-skip jobs of the old slice, both ways
  task automatic test_ts_table_swap();
    bring_up_pair(make_set(2, 8), 2);
    for (int round = 0; round < 2; round++) begin
      int old_set = round ? 2 : 1;
      int new_set = round ? 1 : 2;
      env.set_ready(ReadyStall);
      env.apb.write(RegStatus, 32'h0008_0000);
      void'(issue(ProfileDense, 4, 4, 0, 30, MethodRdoq, 1, 1, 31, 1, old_set));
      for (int i = 0; i < 11; i++)
        void'(issue(ProfileDense, 3 + i % 3, 5 - i % 2, i % 3, 26 + i, i % 4, i % 4 != 3,
                    1'(i % 2), 31, 0, old_set));
      wait_cycles(1500);
      void'(issue(ProfileDense, 4, 3, 0, 30, MethodSdh, 1, 1, 31, 1, new_set));
      for (int i = 0; i < 11; i++)
        void'(issue(ProfileRandom, 5 - i % 3, 3 + i % 2, i % 3, 27 + i, i % 4, i % 3 != 0,
                    1'(i % 2), 31, 0, new_set));
      wait_cycles(2500);
      env.set_ready(ReadyRandom, 60);
      env.wait_idle(300000);
      expect_reg(RegStatus, 32'h0009_0000, {12'd0, 1'b1, 2'd0, 1'(round == 1), 16'd0},
                 "swap seen");
    end
  endtask

  // QP -12 and 63 at 10 bits, -13 rejected; 8 bits rejects -1
  task automatic test_qp_extremes();
    int result;
    bring_up();
    void'(issue(ProfileDense, 3, 3, 0, -12, MethodDq, 0, 1, 31, 1, 1));
    for (int m = 0; m < 4; m++) begin
      void'(issue(ProfileDense, 3, 3, 0, -12, m));
      void'(issue(ProfileDense, 3, 3, 0, 63, m));
      void'(issue(ProfileDense, 2, 3, 1, -12, m));
      void'(issue(ProfileDense, 3, 2, 2, 63, m));
      void'(issue(ProfileDense, 2, 2, 0, 63, m, 1));
      void'(issue(ProfileDense, 2, 2, 0, -12, m, 1));
    end
    void'(issue(ProfileDense, 2, 2, 0, -13, MethodDq));
    env.wait_idle(200000);
    env.load(make_set(2, 8), 2, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 2 gave %0d", result));
    void'(issue(ProfileDense, 3, 3, 0, 0, MethodDq, 0, 1, 31, 1, 2));
    void'(issue(ProfileDense, 3, 3, 0, -1, MethodDq, 0, 1, 31, 0, 2));
    void'(issue(ProfileDense, 3, 3, 0, 63, MethodRdoq, 0, 1, 31, 0, 2));
    env.wait_idle(100000);
  endtask

  // 4x16 and 32x8 (gamma 0) against odd-sum sizes (gamma 1)
  task automatic test_gamma_sizes();
    int sizes[7][2] = '{'{2, 4}, '{5, 3}, '{4, 2}, '{3, 5}, '{2, 3}, '{4, 3}, '{5, 6}};
    bring_up();
    void'(issue(ProfileDense, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    foreach (sizes[i])
      for (int m = 0; m < 4; m++)
        void'(issue(ProfileDense, sizes[i][0], sizes[i][1], 0, 27 + m, m));
    void'(issue(ProfileDense, 2, 4, 1, 30, MethodDq));
    void'(issue(ProfileDense, 5, 3, 2, 30, MethodRdoq));
    env.wait_idle(300000);
  endtask

  // Place nonzero values at two scan positions of CG 0 of a 4x4 block
  function automatic dtq_tb_job span_job(int first, int last, int extra_zero_value);
    int order[$];
    real step;
    dtq_tb_job job = new_job(ProfileZero, 2, 2, 0, 30, MethodSdh);
    step = step_of(job.desc, 10);
    scan_order(4, 4, order);
    job.coef[order[first]] = clamp16(-1.02 * step);
    job.coef[order[last]]  = clamp16(2.0 * step);
    for (int p = first + 1; p < last; p++)
    job.coef[order[p]] = clamp16(extra_zero_value * step / 100.0);
    return job;
  endfunction

  // First and last nonzero 3 apart versus 4, and a fix-up that raises a zero
  task automatic test_sdh_span();
    bring_up();
    void'(issue(ProfileZero, 2, 2, 0, 30, MethodSdh, 0, 1, 31, 1, 1));
    for (int first = 0; first < 8; first++) begin
      env.issuer.push(span_job(first, first + 3, 0));
      env.issuer.push(span_job(first, first + 4, 0));
      env.issuer.push(span_job(first, first + 5, 48));
    end
    for (int i = 0; i < 20; i++) void'(issue(ProfileRandom, 3, 3, i % 3, 26 + i % 8, MethodSdh));
    env.wait_idle(200000);
  endtask

  // Twelve dense 32x32 jobs fill every slot, so pairs finish together in one lane
  task automatic test_dense_32x32();
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileDense, 5, 5, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 13; i++) void'(issue(ProfileDense, 5, 5, 0, 28 + i % 5, MethodDq));
    env.wait_idle(400000);
  endtask

  // 32x32, 4x4, 8x8 in sequence in every slot
  task automatic test_slot_sequence();
    bring_up();
    void'(issue(ProfileDense, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 12; i++) begin
      void'(issue(ProfileDense, 5, 5, 0, 30, MethodDq));
      void'(issue(ProfileDense, 2, 2, 0, 30, MethodDq));
      void'(issue(ProfileDense, 3, 3, 0, 30, MethodDq));
    end
    env.wait_idle(400000);
  endtask

  // Sub-threshold coefficients above the last possible CG
  task automatic test_sparse_subthreshold();
    dtq_tb_job job;
    int order[$];
    bring_up();
    void'(issue(ProfileSubThreshold, 3, 3, 0, 30, MethodRdoq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 12; i++) begin
      job = new_job(ProfileSubThreshold, 3 + i % 3, 3 + (i / 3) % 2, 0, 30, i % 4);
      scan_order(job.width, job.height, order);
      job.coef[order[5]] = clamp16(3.0 * step_of(job.desc, 10));
      env.issuer.push(job);
      void'(issue(ProfileSparse, 4, 4, 0, 34, i % 4));
    end
    env.wait_idle(300000);
  endtask

  // Full-scale 32x32 at QP -12 and 4x4 at QP 63
  task automatic test_full_scale();
    bring_up();
    void'(issue(ProfileFullScale, 5, 5, 0, -12, MethodDq, 0, 1, 31, 1, 1));
    for (int m = 0; m < 4; m++) begin
      void'(issue(ProfileFullScale, 5, 5, 0, -12, m));
      void'(issue(ProfileFullScale, 6, 6, 0, -12, m));
      void'(issue(ProfileFullScale, 2, 2, 0, 63, m));
      void'(issue(ProfileDense, 2, 2, 0, 63, m));
    end
    env.wait_idle(400000);
  endtask

  // Every error status
  task automatic test_error_status();
    dtq_tb_job job;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDz, 0, 1, 31, 0, 5));
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDz, 0, 1, 31, 0, 0));
    job = new_job(ProfileRandom, 3, 3, 0, 30, MethodDz);
    job.desc.log2w = 3'd7;
    env.issuer.push(job);
    job = new_job(ProfileRandom, 3, 3, 0, 30, MethodDz);
    job.desc.log2h = 3'd1;
    env.issuer.push(job);
    void'(issue(ProfileRandom, 6, 2, 1, 30, MethodDz));
    void'(issue(ProfileRandom, 6, 6, 0, 30, MethodRdoq, 1));
    void'(issue(ProfileRandom, 2, 2, 3, 30, MethodDz));
    void'(issue(ProfileRandom, 2, 2, 0, 30, 5));
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 29));
    void'(issue(ProfileRandom, 2, 2, 0, -20, MethodDz));
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz));
    env.wait_idle(100000);

    // Duplicate tag while the first job waits for its block
    env.src.hold = 1;
    job = issue(ProfileRandom, 3, 3, 0, 30, MethodRdoq);
    begin
      dtq_tb_job twin = new_job(
          ProfileRandom, 3, 3, 0, 30, MethodRdoq, 0, 1, 31, 0, 1, int'(job.desc.tag)
      );
      twin.force_status = StatusDupTag;
      env.issuer.push(twin);
    end
    wait_cycles(200);
    env.src.hold = 0;
    env.wait_idle(100000);
  endtask

  // Error descriptor, then 32 descriptors before its block arrives
  task automatic test_error_then_32();
    longint last_accept;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.src.hold = 1;
    void'(issue(ProfileRandom, 3, 3, 3, 30, MethodDq));
    for (int i = 0; i < 32; i++) void'(issue(ProfileRandom, 2 + i % 2, 2, 0, 30, i % 4));
    last_accept = longint'(tb_if.cycle);
    while (env.issuer.pending > 0 && longint'(tb_if.cycle) - last_accept < 500) begin
      int waiting = env.issuer.pending;
      @(negedge clk);
      if (env.issuer.pending != waiting) last_accept = longint'(tb_if.cycle);
    end
    $display("NOTE: %0d descriptors waiting when the error job's block is released",
             env.issuer.pending);
    env.src.hold = 0;
    env.wait_idle(200000);
  endtask

  // Short block and a block with the wrong TID
  task automatic test_len_and_tid();
    dtq_tb_job job;
    dtq_tb_job rogue;
    logic [31:0] count;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.write(RegCntTidMismatch, 0);
    env.apb.write(RegCntLenError, 0);
    job = new_job(ProfileRandom, 4, 4, 0, 30, MethodRdoq);
    job.coef_beats = 5;
    job.force_status = StatusLenError;
    env.issuer.push(job);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodRdoq));
    env.wait_idle(50000);
    env.src.hold = 1;
    job = issue(ProfileRandom, 3, 3, 0, 30, MethodDq);
    wait_cycles(100);
    rogue = new_job(ProfileRandom, 3, 3, 0, 30, MethodDq);
    rogue.coef_tid = job.desc.tag + 8'd1;
    env.src.blocks = new();
    env.src.push(rogue);
    env.src.push(job);
    env.src.hold = 0;
    env.wait_idle(50000);
    env.apb.read(RegCntTidMismatch, count);
    if (count != 1) dtq_tb_log::error($sformatf("CNT_TID_MISMATCH %0d, expected 1", count));
    env.apb.read(RegCntLenError, count);
    if (count != 1) dtq_tb_log::error($sformatf("CNT_LEN_ERROR %0d, expected 1", count));
  endtask

  // Reset in mid-block with the source going on, then traffic
  task automatic run_reset_mid_block(bit same_tag);
    dtq_tb_job job;
    int result;
    logic [TagW-1:0] stale_tag;
    bring_up();
    void'(issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 6; i++) void'(issue(ProfileDense, 4, 4, 0, 30, MethodDq));
    job = issue(ProfileDense, 5, 5, 0, 30, MethodDq);
    stale_tag = job.desc.tag;
    while (env.src.beats_sent < 7 * 16 + 4 + 20) @(negedge clk);
    env.reset(6, 1);
    wait_cycles(3);
    env.load(make_set(1, 10), 1, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("reload gave %0d", result));
    if (same_tag) begin
      job = new_job(ProfileDense, 5, 5, 0, 30, MethodDq, 0, 1, 31, 1, 1, int'(stale_tag));
      env.issuer.push(job);
    end else begin
      void'(issue(ProfileDense, 5, 5, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    end
    for (int i = 0; i < 8; i++) void'(random_job(1));
    env.wait_idle(300000);
  endtask

  // Resets with beats offered on every output, with the loader's address
  // held, with bursts outstanding and in running traffic. After each, no
  // TVALID or ARVALID may appear before a descriptor or a LOAD is issued.
  task automatic test_reset_outputs_quiet();
    int result;
    bit accepted;
    for (int round = 0; round < 4; round++) begin
      longint waited = 0;
      int bursts;
      int completed;
      bring_up();
      env.set_ready(ReadyAlways);
      void'(issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
      env.wait_idle(20000);
      case (round)
        0: begin
          env.set_ready(ReadyStall);
          for (int i = 0; i < 8; i++) void'(issue(ProfileDense, 3 + i % 2, 4, i % 3, 30, i % 4));
          while (!(tb_if.lvl_tvalid && tb_if.rec_tvalid && tb_if.met_tvalid) &&
                 waited < 20000) begin
            @(negedge clk);
            waited++;
          end
        end
        1: begin
          env.axi.ar_ready.mode = ReadyStall;
          env.load_start(make_set(2, 8), 2, accepted);
          while (!tb_if.arvalid && waited < 2000) begin
            @(negedge clk);
            waited++;
          end
        end
        2: begin
          env.set_ready(ReadyNinety);
          for (int i = 0; i < 6; i++) void'(issue(ProfileDense, 4, 3 + i % 2, 0, 28, i % 4));
          env.axi.latency_min = 100;
          env.axi.latency_max = 150;
          bursts = env.axi.bursts;
          env.load_start(make_set(2, 8), 2, accepted);
          while (env.axi.bursts < bursts + 3 && waited < 2000) begin
            @(negedge clk);
            waited++;
          end
        end
        default: begin
          env.set_ready(ReadyRandom, 50);
          env.src.gap_percent = 70;
          completed = env.sb.completed;
          for (int i = 0; i < 30; i++)
            void'(issue(ProfileRandom, 2 + i % 4, 2 + (i / 2) % 4, i % 3 == 1, 20 + i, i % 4));
          while (!(env.sb.completed > completed && env.src.busy) && waited < 20000) begin
            @(negedge clk);
            waited++;
          end
        end
      endcase
      $display("NOTE: round %0d, reset at cycle %0d: TVALID %b%b%b ARVALID %b, %0d bursts",
               round, tb_if.cycle, tb_if.lvl_tvalid, tb_if.rec_tvalid, tb_if.met_tvalid,
               tb_if.arvalid, env.axi.bursts);
      env.reset((round == 3) ? 1 : 4, round == 3);
      env.src.gap_percent = 0;
      env.axi.ar_ready.mode = ReadyAlways;
      env.axi.latency_min = 4;
      env.axi.latency_max = 12;

      // Quiet until something is issued
      for (int cycle = 0; cycle < 400; cycle++) begin
        @(posedge clk);
        if (tb_if.lvl_tvalid || tb_if.rec_tvalid || tb_if.met_tvalid || tb_if.arvalid) begin
          dtq_tb_log::error($sformatf("output valid %0d cycles after reset with nothing issued",
                                      cycle));
          break;
        end
      end

      // Traffic again, against the model
      env.set_ready(ReadyRandom, 70);
      env.load(make_set(1, 10), 1, result);
      if (result != LoadOk) dtq_tb_log::error($sformatf("reload gave %0d", result));
      void'(issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
      for (int i = 0; i < 8; i++)
        void'(issue(ProfileRandom, 2 + i % 3, 4 - i % 3, i % 3, 24 + 2 * i, i % 4, 0, 1'(i % 2)));
      env.wait_idle(100000);
    end
  endtask

  // Cancels before the block, while queued, and of unknown tags
  task automatic test_cancel_early();
    dtq_tb_job jobs[$];
    logic [31:0] count;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.write(RegCntCancelDrop, 0);
    env.src.hold = 1;
    for (int i = 0; i < 10; i++) jobs.push_back(issue(ProfileDense, 3 + i % 2, 3, 0, 30, i % 4));
    wait_cycles(100);
    for (int i = 0; i < 10; i += 3) env.issuer.cancel(jobs[i].desc.tag, jobs[i], 0, 0);
    env.issuer.cancel(8'hEE, null, 0, 0);
    wait_cycles(50);
    env.src.hold = 0;
    env.wait_idle(100000);
    env.apb.read(RegCntCancelDrop, count);
    if (count != 1) dtq_tb_log::error($sformatf("CNT_CANCEL_DROP %0d, expected 1", count));

    // Reuse of a cancelled tag
    begin
      dtq_tb_job again = new_job(
          ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 0, 1, int'(jobs[0].desc.tag)
      );
      env.issuer.push(again);
    end
    env.wait_idle(50000);
  endtask

  // Cancel in the cycle of the first TVALID and one cycle later
  task automatic test_cancel_first_valid();
    dtq_tb_job job;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    for (int i = 0; i < 8; i++) begin
      env.set_ready(i[1] ? ReadyStall : ReadyAlways);
      job = issue(ProfileDense, 3, 3, 0, 30, MethodRdoq);
      env.issuer.cancel(job.desc.tag, job, 1, i % 2);
      void'(issue(ProfileDense, 2, 2, 0, 30, MethodRdoq));
      wait_cycles(3000);
      env.set_ready(ReadyAlways);
      env.wait_idle(50000);
    end
  endtask

  // Cancel during traceback with a job waiting for pages, then reuse the id
  task automatic test_cancel_traceback();
    dtq_tb_job victim;
    dtq_tb_job jobs[$];
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.set_ready(ReadyStall);
    for (int round = 0; round < 4; round++) begin
      victim = issue(ProfileDense, 5, 5, 0, 30, MethodDq);
      for (int i = 0; i < 16; i++) jobs.push_back(issue(ProfileDense, 5, 5, 0, 30, MethodDq));
      while (victim.first_coef_cycle < 0) @(negedge clk);
      wait_cycles(64 + 2 * 1024 + round * 40);
      env.issuer.cancel(victim.desc.tag, victim, 0, 0);
      wait_cycles(200);
      env.set_ready(ReadyNinety);
      env.wait_idle(300000);
      env.set_ready(ReadyStall);
      void'(issue(ProfileDense, 3, 3, 0, 30, MethodDq));
    end
    env.set_ready(ReadyNinety);
    env.wait_idle(100000);
  endtask

  // Two LOADs before a slice start: the second is refused
  task automatic test_table_two_loads();
    logic [31:0] value;
    bit accepted;
    int result;
    dtq_tb_tables set2 = make_set(2, 10);
    dtq_tb_tables set3 = make_set(3, 8);
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.axi.latency_min = 40;
    env.axi.latency_max = 60;
    env.load_start(set2, 2, accepted, 64'h40_0000);
    if (!accepted) dtq_tb_log::error("first LOAD refused by the scoreboard");
    env.axi.write_image(64'h50_0000, set3.words);
    env.apb.write(RegLoadAddrLo, 32'h50_0000);
    env.apb.write(RegLoadCmd, 32'h8000_0003);
    if (env.sb.load_accept(3, set3))
      dtq_tb_log::error("scoreboard took a second LOAD during the first");
    expect_reg(RegIrqRaw, 32'h4, 32'h4, "LOAD_REFUSED after a second LOAD");
    env.load_wait(result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("first LOAD gave result %0d", result));
    expect_reg(RegStatus, 32'h0071_F3F3,
               (32'd1 << 20) | (32'd1 << 16) | (32'd1 << 12) | (32'd1 << 8) | (32'd2 << 4) | 32'd1,
               "STATUS after the first LOAD");
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 2));
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 0, 2));
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 0, 3));
    env.wait_idle(50000);
  endtask

  // The slice start has been taken into the one-entry input register, the
  // port takes no further descriptor, and the job sends nothing
  task automatic expect_waiting(dtq_tb_job job, dtq_tb_job follower, string what);
    if (job.accept_cycle < 0)
      dtq_tb_log::error($sformatf("%s: slice start not taken into the input register", what));
    if (follower.accept_cycle >= 0 || job.first_valid_cycle >= 0 || job.met_done)
      dtq_tb_log::error($sformatf("%s: slice start went ahead without its set", what));
  endtask

  // A slice start before its LOAD waits in the input register, so the port
  // takes no further descriptor and the job sends nothing until the LOAD
  task automatic test_table_slice_before_load();
    dtq_tb_job job;
    dtq_tb_job follower;
    int result;
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.write(RegStatus, 32'h0008_0000);
    job = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 4);
    follower = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 0, 4);
    wait_cycles(300);
    expect_waiting(job, follower, "set 4 not loaded");
    env.load(make_set(4, 8), 4, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 4 gave %0d", result));
    env.wait_idle(50000);
    expect_reg(RegStatus, 32'h0009_0000, 32'h0008_0000, "swap back to bank 0");
  endtask

  // A LOAD that meets an AXI error response, then a good LOAD
  task automatic test_table_axi_error();
    int result;
    dtq_tb_job job;
    dtq_tb_job follower;
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.axi.error_addr = env.image_base + 64'h2_0000 + 16 * 45;
    env.load(make_set(2, 8), 2, result);
    if (result != LoadBusError)
      dtq_tb_log::error($sformatf("LOAD with SLVERR gave result %0d", result));
    expect_reg(RegIrqRaw, 32'h3, 32'h2, "LOAD_ERROR after SLVERR");
    job = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 2);
    follower = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 0, 2);
    wait_cycles(300);
    expect_waiting(job, follower, "set 2 failed to load");
    env.axi.error_addr = -1;
    env.axi.error_resp = 2'b11;
    env.load(make_set(2, 8), 2, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("second LOAD gave %0d", result));
    env.wait_idle(50000);

    // Malformed image
    begin
      dtq_tb_tables bad = make_set(3, 10);
      bad.words[0] = 32'h0;
      env.load(bad, 3, result);
      if (result != LoadMalformed)
        dtq_tb_log::error($sformatf("bad magic gave result %0d", result));
    end
  endtask

  // A slice start waits for a set whose LOAD then fails on an AXI error, and
  // binds only to the image of the later LOAD that succeeds
  task automatic test_table_load_fail_waiting();
    int result;
    dtq_tb_job job;
    dtq_tb_job follower;
    dtq_tb_job more[$];
    bit accepted;
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.set_ready(ReadyRandom, 60);

    // Slice start for set 5 before any LOAD of it
    job = issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 5);
    follower = issue(ProfileDense, 4, 3, 1, 30, MethodRdoq, 0, 0, 31, 0, 5);
    for (int i = 0; i < 4; i++)
      more.push_back(issue(ProfileRandom, 3, 2 + i % 2, 0, 30, i % 4, 0, 1, 31, 0, 5));
    wait_cycles(200);
    expect_waiting(job, follower, "before the LOAD");

    // 8-bit image under set 5 with an error on a rate-row beat, after a long latency
    env.axi.latency_min = 60;
    env.axi.latency_max = 90;
    env.axi.error_addr = env.image_base + 64'h5_0000 + 16 * 170;
    env.load_start(make_set(5, 8), 5, accepted);
    wait_cycles(40);
    expect_waiting(job, follower, "during the failing LOAD");
    env.load_wait(result);
    if (result != LoadBusError)
      dtq_tb_log::error($sformatf("LOAD with SLVERR gave result %0d", result));
    expect_reg(RegStatus, 32'h0002_0303, 32'h0000_0100, "banks after the failed LOAD");
    wait_cycles(300);
    expect_waiting(job, follower, "after the failed LOAD");

    // The 10-bit image under set 5 succeeds, so the jobs take its tables
    env.axi.error_addr = -1;
    env.axi.latency_min = 4;
    env.axi.latency_max = 12;
    env.load(make_set(5, 10), 5, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("second LOAD of set 5 gave %0d", result));
    env.wait_idle(50000);
    if (job.tables == null || job.tables.bit_depth != 10)
      dtq_tb_log::error("slice start was not bound to the image of the LOAD that succeeded");
  endtask

  // A slice start waits for a set that no bank holds any more, and a LOAD of
  // another set is accepted and finishes while it waits
  task automatic test_table_load_other_waiting();
    int result;
    dtq_tb_job job;
    dtq_tb_job follower;
    bit accepted;
    bring_up();
    env.set_ready(ReadyRandom, 70);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.load(make_set(2, 8), 2, result);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 2));
    env.wait_idle(50000);

    // Set 1 sits swapped out in the other bank, and a LOAD of set 3 removes it
    env.load(make_set(3, 10), 3, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 3 gave %0d", result));
    job = issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1);
    follower = issue(ProfileDense, 3, 4, 2, 30, MethodSdh, 0, 1, 31, 0, 1);
    wait_cycles(200);
    expect_waiting(job, follower, "set 1 removed by a LOAD");

    // A LOAD of set 4 is accepted and succeeds while the slice start waits
    env.axi.latency_min = 30;
    env.axi.latency_max = 50;
    env.load_start(make_set(4, 10), 4, accepted);
    if (!accepted) dtq_tb_log::error("LOAD of set 4 expected to be accepted");
    wait_cycles(30);
    expect_waiting(job, follower, "during the LOAD of set 4");
    env.load_wait(result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 4 gave %0d", result));
    wait_cycles(300);
    expect_waiting(job, follower, "after the LOAD of set 4");
    expect_reg(RegStatus, 32'h0001_F3F3,
               (32'd4 << 12) | (32'd1 << 8) | (32'd2 << 4) | 32'd1,
               "bank 1 ready with set 4, bank 0 active with set 2");

    // Set 1 comes back as the 8-bit image, and the waiting jobs take it
    env.axi.latency_min = 4;
    env.axi.latency_max = 12;
    env.load(make_set(1, 8), 1, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("reload of set 1 gave %0d", result));
    env.wait_idle(50000);
    if (job.tables == null || job.tables.bit_depth != 8)
      dtq_tb_log::error("slice start was not bound to the reloaded image of set 1");
    expect_reg(RegStatus, 32'h0001_0000, 32'h0001_0000, "swap to bank 1");
  endtask

  // Swap while lanes still hold jobs of the old set
  task automatic test_table_swap_in_flight();
    int result;
    bring_up();
    env.set_ready(ReadyStall);
    void'(issue(ProfileDense, 4, 4, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 10; i++) void'(issue(ProfileDense, 4, 4, i % 3, 30, i % 4));
    env.load(make_set(2, 8), 2, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 2 gave %0d", result));
    env.apb.write(RegStatus, 32'h0008_0000);
    void'(issue(ProfileDense, 4, 4, 0, 30, MethodDq, 0, 1, 31, 1, 2));
    for (int i = 0; i < 10; i++) void'(issue(ProfileDense, 4, 4, i % 3, 30, i % 4, 0, 1, 31, 0, 2));
    wait_cycles(2000);
    env.set_ready(ReadyNinety);
    env.wait_idle(200000);
    expect_reg(RegStatus, 32'h0009_0000, 32'h0008_0000, "swap seen");
  endtask

  // Slice start returning to the previous set while a LOAD is pending
  task automatic test_table_swap_back();
    int result;
    dtq_tb_job back;
    dtq_tb_job follower;
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.load(make_set(2, 8), 2, result);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 2));
    env.wait_idle(50000);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 2));
    env.wait_idle(50000);

    // The other bank holds set 1 swapped out, and a LOAD of set 3 removes it
    env.axi.latency_min = 200;
    env.axi.latency_max = 300;
    // The slice start follows the first burst, so the LOAD has been accepted
    fork
      env.load(make_set(3, 10), 3, result);
      begin
        int bursts = env.axi.bursts;
        while (env.axi.bursts == bursts) @(negedge clk);
        back = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1);
        follower = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 0, 1);
      end
    join
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 3 gave %0d", result));
    wait_cycles(200);
    expect_waiting(back, follower, "set 1 removed by a LOAD");
    env.axi.latency_min = 4;
    env.axi.latency_max = 12;
    env.load(make_set(1, 10), 1, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("reload of set 1 gave %0d", result));
    env.wait_idle(50000);
  endtask

  // A set loaded and never used, then loaded over
  task automatic test_table_unused_set();
    int result;
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.load(make_set(7, 8), 7, result);
    for (int i = 0; i < 10; i++) void'(random_job(1));
    env.load(make_set(8, 10), 8, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD over an unused set gave %0d", result));
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 8));
    for (int i = 0; i < 5; i++) void'(random_job(8));
    env.wait_idle(200000);
  endtask

  // List id of a block: 4x4 lists from 2, 8x8 from 8, 16x16 from 14, 32x32 from
  // 20, each group intra Y, Cb, Cr then inter Y, Cb, Cr, and 26 and 27 for 64
  function automatic int list_id_of(int log2w, int log2h, int comp, bit intra);
    int side = (log2w > log2h) ? log2w : log2h;
    int group_first[5] = '{2, 8, 14, 20, 26};
    if (side >= 6) return intra ? 26 : 27;
    return group_first[side-2] + (intra ? 0 : 3) + comp;
  endfunction

  // Fixed mix of the architecture, 100 jobs, every output ready 90% of cycles
  // One batch of the architecture's fixed mix, 100 dense jobs in random order.
  // With lists, every job takes the list of its size and kind from set 2.
  function automatic void build_mix(ref dtq_tb_job mix[$], input bit lists = 0);
    int luma[11][3] = '{
        '{2, 2, 6},
        '{3, 3, 10},
        '{2, 3, 4},
        '{4, 4, 12},
        '{3, 4, 6},
        '{2, 4, 2},
        '{5, 5, 8},
        '{4, 5, 5},
        '{3, 5, 2},
        '{6, 6, 3},
        '{5, 6, 2}
    };
    int chroma[6][3] = '{'{2, 2, 10}, '{3, 3, 10}, '{2, 3, 4}, '{4, 4, 8}, '{3, 4, 4}, '{5, 5, 4}};
    int methods[20] = '{3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 2, 2, 2, 2, 2, 1, 1, 1, 0, 0};
    int n = 0;
    mix = {};
    for (int c = 0; c < 2; c++) begin
      int count = c ? 6 : 11;
      for (int i = 0; i < count; i++) begin
        int size[3];
        for (int f = 0; f < 3; f++) size[f] = c ? chroma[i][f] : luma[i][f];
        for (int k = 0; k < size[2]; k++) begin
          bit swap = (size[0] != size[1]) && k[0];
          int log2w = swap ? size[1] : size[0];
          int log2h = swap ? size[0] : size[1];
          int comp = c ? 1 + k % 2 : 0;
          mix.push_back(new_job(
                        ProfileDense,
                        log2w,
                        log2h,
                        comp,
                        $urandom_range(
                            42, 22
                        ),
                        methods[n%20],
                        0,
                        n[0],
                        lists ? list_id_of(log2w, log2h, comp, n[0]) : 31,
                        0,
                        lists ? 2 : 1
                        ));
          n++;
        end
      end
    end
    mix.shuffle();
  endfunction

  // Six batches back to back, every output ready 90% of cycles. Streams are
  // in issue order, so the output of batches two to five lies between the
  // last beats of the first and fifth batches, with the sixth queued behind
  // them. That gives the sustained figure without the fill and the drain.
  // With lists, set 2 holds the non-flat lists and every job of the mix takes
  // the list of its size and kind.
  task automatic test_throughput(bit lists = 0);
    localparam int Batches = 6;
    dtq_tb_job batch[Batches][$];
    longint coefs[Batches];
    longint last_beat[Batches];
    longint start;
    longint finish;
    longint measured;
    longint total;
    real sustained;
    real lowest;
    real overall;
    int lowest_batch;
    longint residence_sum;
    longint residence_min;
    longint residence_max;
    int residence_count;
    int set_id = lists ? 2 : 1;
    string kind = lists ? " with scaling lists" : "";
    if (lists && !lists_present)
      dtq_tb_log::error("table_image_b10_lists.hex not found, no list image to run");
    bring_up(set_id, lists ? 11 : 10);
    void'(issue(ProfileDense, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, set_id));
    env.wait_idle(20000);
    env.set_ready(ReadyNinety);
    total = 0;
    for (int b = 0; b < Batches; b++) begin
      dtq_tb_job mix[$];
      build_mix(mix, lists);
      batch[b] = mix;
      coefs[b] = 0;
      foreach (batch[b][i]) begin
        coefs[b] += batch[b][i].count;
        env.issuer.push(batch[b][i]);
      end
      total += coefs[b];
    end
    while (batch[0][0].accept_cycle < 0 && tb_if.cycle < max_cycles) @(negedge clk);
    start = batch[0][0].accept_cycle;
    env.wait_idle(1500000);
    finish = 0;
    foreach (env.sinks[i])
      if (env.sinks[i].last_beat_cycle > finish) finish = env.sinks[i].last_beat_cycle;
    for (int b = 0; b < Batches; b++) last_beat[b] = batch[b][$].last_cycle;

    // Batches two to five together, and each of them alone
    measured = 0;
    for (int b = 1; b <= 4; b++) measured += coefs[b];
    sustained = real'(measured) / real'(last_beat[4] - last_beat[0]);
    lowest = 1.0e9;
    lowest_batch = 0;
    for (int b = 1; b <= 4; b++) begin
      real rate = real'(coefs[b]) / real'(last_beat[b] - last_beat[b-1]);
      $display(
          "NOTE: throughput of batch %0d alone, %0d coefficients in %0d cycles, %.3f per cycle",
          b + 1, coefs[b], last_beat[b] - last_beat[b-1], rate);
      if (rate < lowest) begin
        lowest = rate;
        lowest_batch = b + 1;
      end
    end
    overall = real'(total) / real'(finish - start + 1);
    $display(
        "MEASURE: throughput%s sustained, batches two to five of six of the fixed mix, %0d coefficients in %0d cycles, %.3f coefficients per cycle (target 4.0)",
        kind, measured, last_beat[4] - last_beat[0], sustained);
    $display(
        "MEASURE: throughput of the slowest single batch, batch %0d, %.3f coefficients per cycle (target 4.0)",
        lowest_batch, lowest);
    $display(
        "NOTE: all six batches, %0d coefficients from the first descriptor to the last beat in %0d cycles, %.3f per cycle; last coefficient beat accepted after %0d cycles",
        total, finish - start + 1, overall, env.src.last_beat_cycle - start + 1);

    // Residence of the dense 32x32 jobs of batches two to five
    residence_sum = 0;
    residence_min = 0;
    residence_max = 0;
    residence_count = 0;
    for (int b = 1; b <= 4; b++)
      foreach (batch[b][i]) begin
        dtq_tb_job job = batch[b][i];
        longint residence = job.met_cycle - job.accept_cycle;
        if (job.desc.log2w != 5 || job.desc.log2h != 5 || job.met_cycle < 0) continue;
        if (residence_count == 0 || residence < residence_min) residence_min = residence;
        if (residence > residence_max) residence_max = residence;
        residence_sum += residence;
        residence_count++;
      end
    if (residence_count > 0)
      $display(
          "NOTE: residence of a dense 32x32 job, descriptor acceptance to its metric beat, over %0d jobs of batches two to five: mean %0d, least %0d, most %0d cycles",
          residence_count, residence_sum / residence_count, residence_min, residence_max);

    foreach (coefs[b])
      if (coefs[b] != 28800)
        dtq_tb_log::error($sformatf("batch %0d holds %0d coefficients, not 28,800", b + 1,
                                    coefs[b]));
    if (sustained < 4.0)
      dtq_tb_log::error($sformatf("throughput %.3f below the target of 4.0", sustained));
    if (lowest < 4.0)
      dtq_tb_log::error($sformatf("batch %0d at %.3f below the target of 4.0", lowest_batch,
                                  lowest));
  endtask

  // Dense 16x16 into an idle lane, first input beat to last level out
  task automatic test_latency();
    dtq_tb_job job;
    longint latency;
    bring_up();
    void'(issue(ProfileDense, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    wait_cycles(100);
    for (int m = scalar_only ? MethodSdh : MethodDq; m >= 0; m--) begin
      job = issue(ProfileDense, 4, 4, 0, 32, m);
      env.wait_idle(20000);
      latency = job.last_lvl_cycle - job.first_coef_cycle + 1;
      $display("MEASURE: latency of a dense 16x16 method %0d job, %0d cycles (target 720)", m,
               latency);
      if (job.lvl_beats != job.tiles || latency > 720)
        dtq_tb_log::error($sformatf("16x16 latency %0d cycles, target 720", latency));
      wait_cycles(100);
    end
  endtask

  // ===========================================================================
  // Quality run
  // ===========================================================================
  // One block of the quality run, drawn from its own seed
  function automatic dtq_tb_job quality_job(int set_id, int unsigned block_seed, bit slice_start);
    dtq_tb_rng rng = new();
    dtq_tb_tables t = env.sb.sets[set_id];
    int low = -6 * (t.bit_depth - 8);
    int comp;
    int limit;
    int log2w;
    int log2h;
    int qp;
    int method;
    int scaling_id;
    int pick;
    bit ts;
    bit intra;
    dtq_tb_profile_e profile;
    dtq_tb_job job;
    rng.seed(block_seed);
    pick = int'(rng.range(99));
    comp = (pick < 60) ? 0 : (pick < 80) ? 1 : 2;
    ts = rng.range(99) < 12;
    limit = (comp != 0 || ts) ? 5 : 6;
    log2w = int'(rng.range(limit, 2));
    log2h = int'(rng.range(limit, 2));
    pick = int'(rng.range(99));
    qp = (pick < 6) ? low : (pick < 12) ? 63 : low + int'(rng.range(63 - low));
    intra = rng.range(1);
    pick = int'(rng.range(99));
    method = (pick < 40) ? MethodDq : (pick < 65) ? MethodRdoq : (pick < 93) ? MethodSdh : MethodDz;
    pick = int'(rng.range(99));
    if (!t.flat_lists) scaling_id = (pick < 70) ? int'(rng.range(27)) : 31;
    else scaling_id = (pick < 10) ? int'(rng.range(27)) : 31;
    pick = int'(rng.range(99));
    profile = (pick < 35) ? ProfileDense : (pick < 65) ? ProfileRandom : (pick < 80) ?
        ProfileSparse : (pick < 90) ? ProfileLarge : (pick < 96) ? ProfileSubThreshold :
        ProfileFullScale;
    job = new(make_desc(env.new_tag(), log2w, log2h, comp, qp, intra, ts, scaling_id, method,
                        slice_start, set_id));
    job.block_seed = block_seed;
    fill_coefs(job, profile, t.bit_depth, rng);
    return job;
  endfunction

  // Seeded random blocks over every size, component, bit depth, QP, method,
  // list and profile, with random output backpressure. Each completed job is
  // written to the quality dump.
  task automatic test_quality();
    int blocks;
    string out;
    int kinds[$] = '{10, 8};
    dtq_tb_tables tables[$];
    int block = 0;
    int slice = 0;
    int result;
    int readiness[4] = '{30, 55, 80, 95};
    longint started;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 10000;
    if (!$value$plusargs("quality_out=%s", out)) out = "";
    if (!max_cycles_given) max_cycles = 400 * longint'(blocks) + 200000;
    if (lists_present) kinds.push_back(11);
    else dtq_tb_log::note("table_image_b10_lists.hex not found, the run has no scaling lists");
    foreach (kinds[s]) tables.push_back(make_set(s + 1, kinds[s]));
    if (out != "") begin
      env.sb.dump_fd = $fopen(out, "w");
      if (env.sb.dump_fd == 0) begin
        dtq_tb_log::error($sformatf("cannot write %s", out));
        return;
      end
      foreach (tables[s]) $fwrite(env.sb.dump_fd, "image %0d %s\n", s + 1, tables[s].path);
    end
    env.reset(8);
    wait_cycles(4);
    started = longint'(tb_if.cycle);
    env.src.gap_percent = 10;
    env.issuer.gap_percent = 5;
    while (block < blocks) begin
      int index = slice % tables.size();
      int set_id = index + 1;
      int length = 30 + $urandom_range(170);
      env.set_ready(ReadyRandom, readiness[$urandom_range(3)]);

      // The scoreboard binds at the transfer and the design at admission, so a
      // LOAD waits until every issued descriptor has left the input register
      if (env.sb.ready_bank(set_id) < 0) begin
        while (env.issuer.pending > 0 || !tb_if.desc_ready) @(negedge clk);
        env.load(tables[index], set_id, result);
        if (result != LoadOk) begin
          dtq_tb_log::error($sformatf("LOAD of set %0d gave %0d", set_id, result));
          break;
        end
      end
      for (int i = 0; i < length && block < blocks; i++) begin
        while (env.issuer.pending >= 48) @(negedge clk);
        env.issuer.push(quality_job(set_id, $urandom(), i == 0));
        block++;
      end
      slice++;
    end
    env.wait_idle(400000);
    $display("NOTE: quality run of %0d blocks in %0d slices, %0d cycles", block, slice,
             longint'(tb_if.cycle) - started);
    if (env.sb.dump_fd != 0) $fclose(env.sb.dump_fd);
    env.sb.dump_fd = 0;
  endtask

  // Checkers against the model alone, with no traffic through the design
  task automatic test_model_crosscheck();
    dtq_tb_job job;
    dtq_tb_tables sets[3];
    dtq_tb_block_t model_recon;
    int order[$];
    int expect_dz[5] = '{6, 3, 8, 0, -2};
    int errors_before;
    sets[1] = make_set(1, 10);
    sets[2] = make_set(2, 8);
    for (int s = 1; s <= 2; s++) begin
      if (!env.sb.use_image(s, sets[s])) dtq_tb_log::error($sformatf("model refused image %0d", s));
      env.sb.sets[s] = sets[s];
    end

    // Levels {3, 2, 4, 0, -1} reconstruct to {6, 3, 8, 0, -2} steps
    job = new_job(ProfileZero, 2, 2, 0, 11, MethodDq);
    scan_order(4, 4, order);
    job.got_level[order[4]] = 3;
    job.got_level[order[3]] = 2;
    job.got_level[order[2]] = 4;
    job.got_level[order[1]] = 0;
    job.got_level[order[0]] = -1;
    dtq_tb_decoder::decode(sets[1], job, job.got_level, job.got_recon);
`ifdef DTQ_TB_MODEL
    void'(dtq_model_dequant(1, 2, 2, 0, 11, 1, 0, 31, MethodDq, job.got_level, model_recon));
`endif
    for (int k = 0; k < 5; k++) begin
      if (job.got_recon[order[4-k]] != 40 * expect_dz[k])
        dtq_tb_log::error($sformatf(
                          "decoder: level %0d gives %0d, expected %0d (step 40)",
                          job.got_level[order[4-k]],
                          job.got_recon[order[4-k]],
                          40 * expect_dz[k]
                          ));
      if (model_recon[order[4-k]] != 40 * expect_dz[k])
        dtq_tb_log::error($sformatf(
                          "model dequant: level %0d gives %0d, expected %0d (step 40)",
                          job.got_level[order[4-k]],
                          model_recon[order[4-k]],
                          40 * expect_dz[k]
                          ));
    end

    // Model outputs must meet every invariant the checkers apply to the design
    for (int i = 0; i < 400; i++) begin
      int set_id = 1 + i % 2;
      int comp = (i % 5 == 4) ? 1 + i % 2 : 0;
      bit ts = (i % 7 == 3);
      int limit = (comp != 0 || ts) ? 5 : 6;
      int low = (set_id == 1) ? -12 : 0;
      job = new_job(
          (i % 3 == 0) ? ProfileDense : ProfileRandom,
          $urandom_range(
              limit, 2
          ),
          $urandom_range(
              limit, 2
          ),
          comp,
          (i % 11 == 0) ? low : low + int'($urandom_range(
              63 - low
          )),
          i % 4,
          ts,
          1'(i % 2),
          31,
          0,
          set_id
      );
      if (!dtq_tb_model::job(job, set_id)) begin
        dtq_tb_log::error("model not linked");
        break;
      end
      if (job.exp_status != StatusOk) begin
        dtq_tb_log::error($sformatf(
                          "model status %0d for a legal job, %s", job.exp_status, job.name()));
        continue;
      end
      job.got_level = job.exp_level;
      job.got_recon = job.exp_recon;
      for (int w = 0; w < MetricWords; w++) job.got_metric[32*w+:32] = job.exp_metric[w];
      job.lvl_beats = job.tiles;
      job.rec_beats = job.tiles;
      job.met_done  = 1;
      job.tables    = sets[set_id];
      job.bound     = 1;
      errors_before = dtq_tb_log::errors;
      env.sb.jobs.push_back(job);
      env.sb.try_complete(job);
      if (dtq_tb_log::errors != errors_before)
        $display("NOTE: checker disagreement on %s", job.name());
    end
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic bit has_scalar_variant(string name);
    case (name)
      "methods_random", "random_backpressure", "sizes_all", "qp_extremes", "gamma_sizes",
          "dense_32x32", "slot_sequence", "sparse_subthreshold", "full_scale", "error_then_32",
          "len_and_tid", "reset_mid_block", "stale_tag_after_reset", "cancel_early",
          "cancel_traceback", "table_two_loads", "table_slice_before_load", "table_axi_error",
          "table_swap_in_flight", "table_swap_back", "table_unused_set", "throughput", "latency",
          "table_load_fail_waiting", "table_load_other_waiting", "reset_outputs_quiet":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_test(string name);
    string base = name;
    int length = name.len();
    if (length > 7 && name.substr(length - 7, length - 1) == "_scalar") begin
      scalar_only = 1;
      base = name.substr(0, length - 8);
      if (!has_scalar_variant(base)) begin
        dtq_tb_log::error($sformatf("test %s has no scalar variant", base));
        return;
      end
    end
    case (base)
      "smoke":                   test_smoke();
      "model_crosscheck":        test_model_crosscheck();
      "reg_access":              test_reg_access();
      "access_after_reset":      test_access_after_reset();
      "dz_offsets":              test_dz_offsets();
      "methods_random":          test_methods_random();
      "random_backpressure":     test_random_backpressure();
      "sizes_all":               test_sizes_all();
      "ts_sizes":                test_ts_sizes();
      "qp_extremes":             test_qp_extremes();
      "gamma_sizes":             test_gamma_sizes();
      "sdh_span":                test_sdh_span();
      "dense_32x32":             test_dense_32x32();
      "slot_sequence":           test_slot_sequence();
      "sparse_subthreshold":     test_sparse_subthreshold();
      "full_scale":              test_full_scale();
      "error_status":            test_error_status();
      "error_then_32":           test_error_then_32();
      "len_and_tid":             test_len_and_tid();
      "reset_mid_block":         run_reset_mid_block(0);
      "stale_tag_after_reset":   run_reset_mid_block(1);
      "cancel_early":            test_cancel_early();
      "cancel_first_valid":      test_cancel_first_valid();
      "cancel_traceback":        test_cancel_traceback();
      "table_two_loads":         test_table_two_loads();
      "table_slice_before_load": test_table_slice_before_load();
      "table_axi_error":         test_table_axi_error();
      "table_swap_in_flight":    test_table_swap_in_flight();
      "table_swap_back":         test_table_swap_back();
      "table_unused_set":        test_table_unused_set();
      "table_load_fail_waiting": test_table_load_fail_waiting();
      "table_load_other_waiting": test_table_load_other_waiting();
      "ts_sizes_all":            test_ts_sizes_all();
      "ts_qp":                   test_ts_qp();
      "ts_last_cg":              test_ts_last_cg();
      "ts_cancel":               test_ts_cancel();
      "ts_table_swap":           test_ts_table_swap();
      "reset_outputs_quiet":     test_reset_outputs_quiet();
      "quality":                 test_quality();
      "throughput":              test_throughput();
      "throughput_lists":        test_throughput(1);
      "latency":                 test_latency();
      default:                   dtq_tb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  task automatic end_test(string reason);
    env.sb.report();
    if (reason != "") dtq_tb_log::error(reason);
    $display("RESULT: test %s seed %0d, %0d errors, cycle %0d", test_name, seed,
             dtq_tb_log::errors, tb_if.cycle);
    if (dtq_tb_log::errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s", test_name);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    max_cycles_given = $value$plusargs("max_cycles=%d", max_cycles);
    if (!max_cycles_given) max_cycles = 1000000;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    void'($urandom(seed));
    $readmemh({case_dir, "/table_image_b10.hex"}, image_b10);
    $readmemh({case_dir, "/table_image_b8.hex"}, image_b8);
    begin
      int fd;
      fd = $fopen({case_dir, "/table_image_b10_lists.hex"}, "r");
      lists_present = fd != 0;
      if (fd != 0) begin
        $fclose(fd);
        $readmemh({case_dir, "/table_image_b10_lists.hex"}, image_lists);
        lists_present = image_lists[0] == 32'h5451_5444;
      end
    end
    if (image_b10[0] != 32'h5451_5444 || image_b8[0] != 32'h5451_5444)
      dtq_tb_log::error("table images missing, run the image generator");
    dtq_tb_model::clear();

    tb_if.rst_n = 0;
    env = new(tb_if);
    env.start();
    fork
      begin
        run_test(test_name);
        end_test("");
      end
      begin
        while (tb_if.cycle < max_cycles) @(posedge clk);
        end_test($sformatf("watchdog: test ran past %0d cycles", max_cycles));
      end
    join_any
  end

endmodule
