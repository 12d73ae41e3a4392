// =============================================================================
// dtq_tb_top.sv : top-level testbench of dtq_top
// =============================================================================

`timescale 1ns / 1ps

module dtq_tb_top;
  import dtq_pkg::*;
  import dtq_tb_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int MaxImageWords = 16384;

  // Image choices of make_set: 8 and 10 are the flat images of that bit depth
  localparam int ImageB8 = 8;
  localparam int ImageB10 = 10;
  localparam int ImageLists = 11;
  localparam int ImageB10Joint = 12;
  localparam int ImageB10JointP6 = 13;
  localparam int ImageB8Joint = 14;

  // Share of the chroma jobs drawn joint by the random generators, where the
  // set holds the joint table
  localparam int JointPercent = 30;
  localparam int ScalarMethods[3] = '{MethodDz, MethodRdoq, MethodSdh};

  logic clk;

  dtq_tb_if tb_if (.clk(clk));

  initial begin
    clk = 0;
    forever #HalfPeriod clk = ~clk;
  end

  // Power-on reset falls before the first clock edge. The simulator models an
  // asynchronous reset as an edge, and a reset synchronizer flop that starts
  // at 0 gives the logic behind it none, so that logic clears only on the
  // first clock edge. Assertions skip that edge for this reason.
  initial begin
    $assertoff;
    tb_if.rst_n = 1;
    #1 tb_if.rst_n = 0;
    @(posedge clk);
    #1 $asserton;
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

  // Loop entry and traceback hand-off of each lane
  for (genvar l = 0; l < NumLanes; l++) begin : g_probe
    assign tb_if.lane_issue[l]    = dut.g_lane[l].u_lane.issue;
    assign tb_if.lane_cg_in[l]    = dut.g_lane[l].u_lane.cg_in;
    assign tb_if.lane_tb_valid[l] = dut.g_lane[l].u_lane.tb_job_valid;
    assign tb_if.lane_tb_ready[l] = dut.g_lane[l].u_lane.tb_job_ready;
    assign tb_if.lane_tb_job[l]   = dut.g_lane[l].u_lane.tb_job;
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      assign tb_if.lane_busy[l][s] = dut.g_lane[l].u_lane.entry_busy[s];
      assign tb_if.lane_left[l][s] = dut.g_lane[l].u_lane.slot_left_o[s];
    end
  end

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
  dtq_tb_env   env;
  int unsigned image_b10        [MaxImageWords];
  int unsigned image_b8         [MaxImageWords];
  int unsigned image_lists      [MaxImageWords];
  int unsigned image_joint      [MaxImageWords];
  int unsigned image_joint_p6   [MaxImageWords];
  int unsigned image_b8_joint   [MaxImageWords];
  bit          lists_present;
  bit          joint_present    [            3];
  string       test_name;
  int          seed;
  longint      max_cycles;
  bit          max_cycles_given;
  string       case_dir;
  bit          scalar_only;

  // Functions, and tasks with no event control of their own, carry
  // no_inline_task so that each compiles as its own C++ function. Inlined, they
  // made the test coroutine too large to compile in reasonable time. Tasks that
  // wait on the clock stay inline, since out of line their waits would resume
  // ahead of the drivers' waits on each edge. Verilator reports the out-of-line
  // reads of bench variables as IMPURE.
  // verilator lint_off IMPURE

  // Image of a set, copied from a generated file and given its set id
  function automatic int unsigned image_word(int image, int index);
    /*verilator no_inline_task*/
    case (image)
      ImageB8:         return image_b8[index];
      ImageLists:      return image_lists[index];
      ImageB10Joint:   return image_joint[index];
      ImageB10JointP6: return image_joint_p6[index];
      ImageB8Joint:    return image_b8_joint[index];
      default:         return image_b10[index];
    endcase
  endfunction

  function automatic string image_file(int image);
    /*verilator no_inline_task*/
    case (image)
      ImageB8:         return "table_image_b8.hex";
      ImageLists:      return "table_image_b10_lists.hex";
      ImageB10Joint:   return "table_image_b10_joint.hex";
      ImageB10JointP6: return "table_image_b10_joint_p6.hex";
      ImageB8Joint:    return "table_image_b8_joint.hex";
      default:         return "table_image_b10.hex";
    endcase
  endfunction

  function automatic dtq_tb_tables make_set(int set_id, int bit_depth);
    /*verilator no_inline_task*/
    dtq_tb_tables t = new();
    int           words = int'(image_word(bit_depth, 2)) / 4;
    if (bit_depth >= ImageB10Joint && !joint_present[bit_depth-ImageB10Joint])
      dtq_tb_log::error($sformatf("%s not found, run the image generator", image_file(bit_depth)));
    t.path  = {case_dir, "/", image_file(bit_depth)};
    t.words = new[words];
    for (int i = 0; i < words; i++) t.words[i] = image_word(bit_depth, i);
    t.words[1] = (t.words[1] & ~32'hF00) | (32'(set_id) << 8);
    if (!t.parse()) dtq_tb_log::error("generated table image does not parse");
    t.set_id = set_id;
    return t;
  endfunction

  // Image with other slice parameters (chroma QP offsets, transform-skip minimum QP)
  function automatic dtq_tb_tables make_set_params(int set_id, int bit_depth, int cb_offset,
                                                   int cr_offset, int ts_min_qp);
    /*verilator no_inline_task*/
    dtq_tb_tables t = make_set(set_id, bit_depth);
    t.words[9]  = 32'(cb_offset) & 32'h1F;
    t.words[10] = 32'(cr_offset) & 32'h1F;
    t.words[11] = (t.words[11] & ~32'h7F) | (32'(ts_min_qp) & 32'h7F);
    t.path      = "";
    if (!t.parse()) dtq_tb_log::error("patched table image does not parse");
    return t;
  endfunction

  // Same image with another CbCr QP offset (slice parameter word 3, bits 12:8)
  function automatic void set_cbcr_offset(dtq_tb_tables t, int offset);
    /*verilator no_inline_task*/
    t.words[11] = (t.words[11] & ~32'h1F00) | ((32'(offset) & 32'h1F) << 8);
    t.path      = "";
    if (!t.parse()) dtq_tb_log::error("patched table image does not parse");
  endfunction

  function automatic int bit_depth_of(int set_id);
    /*verilator no_inline_task*/
    if (env.sb.sets[set_id] != null) return env.sb.sets[set_id].bit_depth;
    return 10;
  endfunction

  function automatic dtq_tb_job new_job(dtq_tb_profile_e profile, int log2w, int log2h, int comp,
                                        int qp, int method, bit ts = 0, bit intra = 1,
                                        int scaling_id = 31, bit slice_start = 0, int set_id = 1,
                                        int tag = -1, int joint = 0, bit csign = 0);
    /*verilator no_inline_task*/
    logic      [TagW-1:0] t = (tag < 0) ? env.new_tag() : TagW'(tag);
    dtq_tb_job            job;

    // Scalar variants: DQ becomes DZ, RDOQ or SDH by tag, and nothing is transform skip
    if (scalar_only) begin
      if (method == MethodDq) method = ScalarMethods[int'(t)%3];
      ts = 0;
    end

    job = new(
        make_desc(
            t,
            log2w,
            log2h,
            comp,
            qp,
            intra,
            ts,
            scaling_id,
            method,
            slice_start,
            set_id,
            joint,
            csign
        )
    );
    fill_coefs(job, profile, bit_depth_of(set_id));
    return job;
  endfunction

  // Joint job of a mode, on the component that codes its residual
  function automatic dtq_tb_job new_joint_job(
      dtq_tb_profile_e profile, int log2w, int log2h, int joint, bit csign, int qp, int method,
      bit ts = 0, bit intra = 1, int scaling_id = 31, bit slice_start = 0, int set_id = 1);
    /*verilator no_inline_task*/
    return new_job(
        profile,
        log2w,
        log2h,
        (joint == JointMode3) ? 2 : 1,
        qp,
        method,
        ts,
        intra,
        scaling_id,
        slice_start,
        set_id,
        -1,
        joint,
        csign
    );
  endfunction

  function automatic dtq_tb_job issue_joint(
      dtq_tb_profile_e profile, int log2w, int log2h, int joint, bit csign, int qp, int method,
      bit ts = 0, bit intra = 1, int scaling_id = 31, bit slice_start = 0, int set_id = 1);
    /*verilator no_inline_task*/
    dtq_tb_job job = new_joint_job(
        profile, log2w, log2h, joint, csign, qp, method, ts, intra, scaling_id, slice_start, set_id
    );
    env.issuer.push(job);
    return job;
  endfunction

  // Legal joint mode of an intra or inter job: 1 to 3 intra, 2 inter
  function automatic int random_joint_mode(bit intra);
    /*verilator no_inline_task*/
    return intra ? int'($urandom_range(3, 1)) : JointMode2;
  endfunction

  function automatic bit set_has_joint(int set_id);
    /*verilator no_inline_task*/
    return env.sb.sets[set_id] != null && env.sb.sets[set_id].joint;
  endfunction

  function automatic dtq_tb_job issue(dtq_tb_profile_e profile, int log2w, int log2h, int comp,
                                      int qp, int method, bit ts = 0, bit intra = 1,
                                      int scaling_id = 31, bit slice_start = 0, int set_id = 1);
    /*verilator no_inline_task*/
    dtq_tb_job job = new_job(
        profile, log2w, log2h, comp, qp, method, ts, intra, scaling_id, slice_start, set_id
    );
    env.issuer.push(job);
    return job;
  endfunction

  // Random legal job of a set. Where the set holds the joint table, a share
  // of the chroma jobs is joint, drawn after the other fields so that a set
  // without it keeps the draws it had.
  function automatic dtq_tb_job random_job(int set_id, int qp_low = 22, int qp_high = 42);
    /*verilator no_inline_task*/
    int              comp = ($urandom_range(99) < 60) ? 0 : $urandom_range(2, 1);
    bit              ts = $urandom_range(99) < 10;
    int              limit = (comp != 0 || ts) ? 5 : 6;
    int              log2w = $urandom_range(limit, 2);
    int              log2h = $urandom_range(limit, 2);
    int              method = $urandom_range(3);
    dtq_tb_profile_e profile = ($urandom_range(1) == 1) ? ProfileDense : ProfileRandom;
    if (comp != 0 && set_has_joint(set_id) && $urandom_range(99) < JointPercent) begin
      bit intra = 1'($urandom_range(1));
      return issue_joint(
          profile,
          log2w,
          log2h,
          random_joint_mode(
              intra
          ),
          1'($urandom_range(
              1
          )),
          $urandom_range(
              qp_high, qp_low
          ),
          method,
          ts,
          intra,
          31,
          0,
          set_id
      );
    end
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
    /*verilator no_inline_task*/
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
    int        result;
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
    bit          slverr;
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
    logic      [31:0] data;
    bit               slverr;
    dtq_tb_job        job;
    int               result;
    longint           released;
    @(negedge clk);
    tb_if.rst_n = 0;
    env.issuer.flush();
    env.sb.flush();
    wait_cycles(5);
    job = new_job(ProfileDense, 2, 2, 0, 30, MethodRdoq, 0, 1, 31, 1, 1);
    env.issuer.push(job);
    tb_if.rst_n = 1;
    released    = longint'(tb_if.cycle);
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
    bring_up(1, ImageB10Joint);
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodRdoq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 60; i++) void'(random_job(1));
    env.wait_idle(400000);
  endtask

  task automatic test_random_backpressure();
    bring_up(1, ImageB10Joint);
    env.set_ready(ReadyRandom, 30);
    env.src.gap_percent    = 30;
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
    env.src.gap_percent    = 15;
    env.issuer.gap_percent = 15;
    for (int slice = 0; slice < 4; slice++) begin
      int set_id = 1 + slice % 2;
      int comp = (slice < 2) ? 0 : 1 + slice % 2;
      bit first = 1;
      for (int w = 2; w <= 5; w++)
      for (int h = 2; h <= 5; h++)
      for (int m = 0; m < 4; m++) begin
        dtq_tb_profile_e profile = ((w + h + m) % 2 == 0) ? ProfileDense : ProfileRandom;
        void'(issue(
            profile,
            w,
            h,
            (comp == 0) ? 0 : 1 + (w + m) % 2,
            $urandom_range(
                42, 22
            ),
            m,
            1,
            1'((w + h) % 2),
            31,
            first,
            set_id
        ));
        first = 0;
      end
    end
    env.wait_idle(900000);
  endtask

  // Smallest QP of a component whose qP before the transform-skip clamp reaches
  // a target, so that chroma jobs meet the minimum through the chroma table
  function automatic int qp_reaching(dtq_tb_tables t, int comp, int target);
    /*verilator no_inline_task*/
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
    int           result;
    int           sizes  [5]              [2] = '{'{2, 2}, '{3, 3}, '{2, 4}, '{4, 3}, '{5, 5}};
    dtq_tb_tables tables [3];
    int           set_ids[3] = '{1, 3, 2};
    int           n = 0;
    tables[1] = make_set_params(3, 10, 5, -7, 16);
    tables[2] = make_set(2, 8);
    bring_up_pair(tables[1], 3);
    tables[0] = env.sb.sets[1];
    env.set_ready(ReadyRandom, 65);
    for (int s = 0; s < 3; s++) begin
      dtq_tb_tables t = tables[s];
      int           low = -6 * (t.bit_depth - 8);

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
            void'(issue(
                profile,
                sizes[n%5][0],
                sizes[n%5][1],
                comp,
                qp,
                m,
                1,
                1'(n % 2),
                31,
                (comp == 0 && q == 0 && m == 0),
                set_ids[s]
            ));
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
    /*verilator no_inline_task*/
    dtq_tb_job job = new_job(
        ProfileZero, log2w, log2h, comp, 30, method, 1, 1'(pattern % 2), 31, slice_start, set_id
    );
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
      1:       job.coef[order[16*cgs-1]] = clamp16(-2.0 * step);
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
        env.issuer.push(ts_pattern_job(
                        w, h, (n % 3 == 2) ? 1 + n % 2 : 0, n % 4, pattern, set_id, first));
        first = 0;
        n++;
      end
    end
    env.wait_idle(600000);
  endtask

  // ---------------------------------------------------------------------------
  // Cancels timed and confirmed on the lane probes. The abandon reaches the
  // lane a few cycles after the cancel transfer, so a cancel counts for a
  // stage only if the stage lasts StageMargin cycles past the transfer.
  // Traceback takes at least one cycle per eight positions.
  // ---------------------------------------------------------------------------
  localparam int StageMargin = 8;
  localparam int StageWait = 40000;

  task automatic cancel_in_loop(dtq_tb_job job, int positions);
    longint deadline = now() + StageWait;
    while (job.positions < positions && now() < deadline) @(negedge clk);
    if (job.positions < positions)
      $display(
          "NOTE: %s issued %0d of %0d positions by the deadline, cancelled anyway",
          job.name(),
          job.positions,
          positions
      );
    env.issuer.cancel(job.desc.tag, job, 0, 0);
  endtask

  task automatic cancel_in_traceback(dtq_tb_job job, int delay);
    longint deadline = now() + StageWait;
    while (job.tb_push_cycle < 0 && now() < deadline) @(negedge clk);
    if (job.tb_push_cycle < 0)
      $display(
          "NOTE: %s not handed to the traceback by the deadline, cancelled anyway", job.name()
      );
    else while (now() < job.tb_push_cycle + delay) @(negedge clk);
    env.issuer.cancel(job.desc.tag, job, 0, 0);
  endtask

  function automatic string cancel_stage(dtq_tb_job job);
    /*verilator no_inline_task*/
    longint at = job.cancel_cycle;
    if (!job.cancel_sent) return "not sent";
    if (job.first_pos_cycle < 0 || at < job.first_pos_cycle) return "before the loop";
    if (job.last_pos_cycle < 0 || at + StageMargin <= job.last_pos_cycle) return "loop";
    if (job.tb_push_cycle < 0 || at < job.tb_push_cycle) return "end of loop or traceback queue";
    if (at + StageMargin < job.tb_push_cycle + job.count / 8) return "traceback";
    return "end of traceback or later";
  endfunction

  // Transform-skip jobs cancelled in their loop and in traceback, with DQ jobs
  // in the other slot of the same lane. A stalled job ahead keeps every later
  // job uncommitted, so each cancel must be honoured.
  task automatic test_ts_cancel();
    dtq_tb_job jobs          [$];
    dtq_tb_job victims       [2];
    string     stage         [2];
    int        reached       [2] = '{0, 0};
    int        beside_dq = 0;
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
        jobs.push_back(
            issue(
            ProfileDense, 5, ts ? 5 - i % 2 : 5, i % 3 == 2, 28 + i % 5, ts ? i % 4 : MethodDq, ts
            ));
      end

      // Loop victim after a fifth to four fifths of its positions, traceback
      // victim up to three fifths into its shortest traceback
      victims[0] = jobs[round[0]?2 : 1];
      victims[1] = jobs[round[0]?4 : 3];
      fork
        cancel_in_loop(victims[0], victims[0].count * (round + 1) / 5);
        cancel_in_traceback(victims[1], victims[1].count / 8 * round / 5);
      join
      wait_cycles(400);
      env.set_ready(ReadyRandom, 60);
      env.wait_idle(300000);

      // Stage of each cancel, and the job in the other slot of its lane
      foreach (victims[v]) begin
        dtq_tb_job job = victims[v];
        string     other = "no block seen";
        stage[v] = cancel_stage(job);
        if ((v == 0 && stage[v] == "loop") || (v == 1 && stage[v] == "traceback")) reached[v]++;
        if (job.lane >= 0)
          foreach (env.probe.started[job.lane][1-job.slot][i]) begin
            dtq_tb_job near = env.probe.started[job.lane][1-job.slot][i];
            if (env.probe.first_position(
                    near
                ) <= job.cancel_cycle &&
                    (near.last_pos_cycle < 0 || near.last_pos_cycle >= job.cancel_cycle)) begin
              other = near.name();
              if (near.desc.method == MethodDq && !near.desc.ts) beside_dq++;
            end
          end
        $display(
            "NOTE: ts_cancel round %0d: %s cancelled at cycle %0d in %s, stage %s (first position %0d, last position %0d, hand-off %0d); other slot running %s",
            round, job.name(), job.cancel_cycle, job.lane >= 0 ? slot_name(job.lane, job.slot
            ) : "no slot", stage[v], job.first_pos_cycle, job.last_pos_cycle, job.tb_push_cycle,
            other);
        if (!job.cancel_sent) dtq_tb_log::error($sformatf("cancel of %s not sent", job.name()));
      end
    end
    $display(
        "NOTE: ts_cancel: %0d cancels confirmed in the loop, %0d in the traceback, %0d with a DQ job running in the other slot",
        reached[0], reached[1], beside_dq);
    if (reached[0] == 0) dtq_tb_log::error("ts_cancel: no cancel met a transform-skip loop");
    if (reached[1] == 0) dtq_tb_log::error("ts_cancel: no cancel met a transform-skip traceback");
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
      void'(issue(
          ProfileDense,
          3 + i % 3,
          5 - i % 2,
          i % 3,
          26 + i,
          i % 4,
          i % 4 != 3,
          1'(i % 2),
          31,
          0,
          old_set
      ));
      wait_cycles(1500);
      void'(issue(ProfileDense, 4, 3, 0, 30, MethodSdh, 1, 1, 31, 1, new_set));
      for (int i = 0; i < 11; i++)
      void'(issue(
          ProfileRandom,
          5 - i % 3,
          3 + i % 2,
          i % 3,
          27 + i,
          i % 4,
          i % 3 != 0,
          1'(i % 2),
          31,
          0,
          new_set
      ));
      wait_cycles(2500);
      env.set_ready(ReadyRandom, 60);
      env.wait_idle(300000);
      expect_reg(RegStatus, 32'h0009_0000, {12'd0, 1'b1, 2'd0, 1'(round == 1), 16'd0}, "swap seen");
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
    /*verilator no_inline_task*/
    int        order                                              [$];
    real       step;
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
    int        order[$];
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
    job            = new_job(ProfileRandom, 3, 3, 0, 30, MethodDz);
    job.desc.log2w = 3'd7;
    env.issuer.push(job);
    job            = new_job(ProfileRandom, 3, 3, 0, 30, MethodDz);
    job.desc.log2h = 3'd1;
    env.issuer.push(job);
    void'(issue(ProfileRandom, 6, 2, 1, 30, MethodDz));
    void'(issue(ProfileRandom, 6, 6, 0, 30, MethodRdoq, 1));
    void'(issue(ProfileRandom, 2, 2, 3, 30, MethodDz));
    void'(issue(ProfileRandom, 2, 2, 0, 30, 5));
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 29));
    void'(issue(ProfileRandom, 2, 2, 0, -20, MethodDz));
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz));

    // Joint descriptors on a bank without the CbCr table: a legal mode is a
    // field error, a size error still wins, and a field error beats a QP error
    void'(issue_joint(ProfileRandom, 3, 3, JointMode2, 0, 30, MethodRdoq));
    void'(issue_joint(ProfileRandom, 2, 3, JointMode3, 1, 30, MethodDq, 0, 1));
    void'(issue_joint(ProfileRandom, 6, 2, JointMode2, 0, 30, MethodDz));
    void'(issue_joint(ProfileRandom, 2, 2, JointMode1, 1, -20, MethodSdh));
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDz, 0, 1, 31, 0, 1));
    env.wait_idle(100000);

    // Duplicate tag while the first job waits for its block
    env.src.hold = 1;
    job          = issue(ProfileRandom, 3, 3, 0, 30, MethodRdoq);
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
    dtq_tb_job        job;
    dtq_tb_job        rogue;
    logic      [31:0] count;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.write(RegCntTidMismatch, 0);
    env.apb.write(RegCntLenError, 0);
    job              = new_job(ProfileRandom, 4, 4, 0, 30, MethodRdoq);
    job.coef_beats   = 5;
    job.force_status = StatusLenError;
    env.issuer.push(job);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodRdoq));
    env.wait_idle(50000);
    env.src.hold = 1;
    job          = issue(ProfileRandom, 3, 3, 0, 30, MethodDq);
    wait_cycles(100);
    rogue          = new_job(ProfileRandom, 3, 3, 0, 30, MethodDq);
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
    dtq_tb_job            job;
    int                   result;
    logic      [TagW-1:0] stale_tag;
    bring_up();
    void'(issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    for (int i = 0; i < 6; i++) void'(issue(ProfileDense, 4, 4, 0, 30, MethodDq));
    job       = issue(ProfileDense, 5, 5, 0, 30, MethodDq);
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
      int     bursts;
      int     completed;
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
          bursts              = env.axi.bursts;
          env.load_start(make_set(2, 8), 2, accepted);
          while (env.axi.bursts < bursts + 3 && waited < 2000) begin
            @(negedge clk);
            waited++;
          end
        end
        default: begin
          env.set_ready(ReadyRandom, 50);
          env.src.gap_percent = 70;
          completed           = env.sb.completed;
          for (int i = 0; i < 30; i++)
          void'(issue(ProfileRandom, 2 + i % 4, 2 + (i / 2) % 4, i % 3 == 1, 20 + i, i % 4));
          while (!(env.sb.completed > completed && env.src.busy) && waited < 20000) begin
            @(negedge clk);
            waited++;
          end
        end
      endcase
      $display("NOTE: round %0d, reset at cycle %0d: TVALID %b%b%b ARVALID %b, %0d bursts", round,
               tb_if.cycle, tb_if.lvl_tvalid, tb_if.rec_tvalid, tb_if.met_tvalid, tb_if.arvalid,
               env.axi.bursts);
      env.reset((round == 3) ? 1 : 4, round == 3);
      env.src.gap_percent   = 0;
      env.axi.ar_ready.mode = ReadyAlways;
      env.axi.latency_min   = 4;
      env.axi.latency_max   = 12;

      // Quiet deadline something is issued
      for (int cycle = 0; cycle < 400; cycle++) begin
        @(posedge clk);
        if (tb_if.lvl_tvalid || tb_if.rec_tvalid || tb_if.met_tvalid || tb_if.arvalid) begin
          dtq_tb_log::error($sformatf(
                            "output valid %0d cycles after reset with nothing issued", cycle));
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
    dtq_tb_job        jobs  [$];
    logic      [31:0] count;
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
    dtq_tb_job jobs   [$];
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
    logic         [31:0] value;
    bit                  accepted;
    int                  result;
    dtq_tb_tables        set2 = make_set(2, 10);
    dtq_tb_tables        set3 = make_set(3, 8);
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
    /*verilator no_inline_task*/
    if (job.accept_cycle < 0)
      dtq_tb_log::error($sformatf("%s: slice start not taken into the input register", what));
    if (follower.accept_cycle >= 0 || job.first_valid_cycle >= 0 || job.met_done)
      dtq_tb_log::error($sformatf("%s: slice start went ahead without its set", what));
  endtask

  // A slice start before its LOAD waits in the input register, so the port
  // takes no further descriptor and the job sends nothing deadline the LOAD
  task automatic test_table_slice_before_load();
    dtq_tb_job job;
    dtq_tb_job follower;
    int        result;
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.write(RegStatus, 32'h0008_0000);
    job      = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 4);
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
    int        result;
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
    job      = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 2);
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
    int        result;
    dtq_tb_job job;
    dtq_tb_job follower;
    dtq_tb_job more     [$];
    bit        accepted;
    bring_up();
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.set_ready(ReadyRandom, 60);

    // Slice start for set 5 before any LOAD of it
    job      = issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 5);
    follower = issue(ProfileDense, 4, 3, 1, 30, MethodRdoq, 0, 0, 31, 0, 5);
    for (int i = 0; i < 4; i++)
      more.push_back(issue(ProfileRandom, 3, 2 + i % 2, 0, 30, i % 4, 0, 1, 31, 0, 5));
    wait_cycles(200);
    expect_waiting(job, follower, "before the LOAD");

    // 8-bit image under set 5 with an error on a rate-row beat, after a long latency
    env.axi.latency_min = 60;
    env.axi.latency_max = 90;
    env.axi.error_addr  = env.image_base + 64'h5_0000 + 16 * 170;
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
    env.axi.error_addr  = -1;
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
    int        result;
    dtq_tb_job job;
    dtq_tb_job follower;
    bit        accepted;
    bring_up();
    env.set_ready(ReadyRandom, 70);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.load(make_set(2, 8), 2, result);
    void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 2));
    env.wait_idle(50000);

    // Set 1 sits swapped out in the other bank, and a LOAD of set 3 removes it
    env.load(make_set(3, 10), 3, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 3 gave %0d", result));
    job      = issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1);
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
    expect_reg(RegStatus, 32'h0001_F3F3, (32'd4 << 12) | (32'd1 << 8) | (32'd2 << 4) | 32'd1,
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
    int        result;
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
        back     = issue(ProfileRandom, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 1);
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

  // One batch of the architecture's fixed mix, 100 dense jobs in random order.
  // Jobs take the scaling lists of mix_lists in turn, or the flat list when
  // it is empty.
  int mix_lists[$];

  function automatic void build_mix(ref dtq_tb_job mix[$]);
    /*verilator no_inline_task*/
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
          mix.push_back(new_job(
                        ProfileDense,
                        swap ? size[1] : size[0],
                        swap ? size[0] : size[1],
                        c ? 1 + k % 2 : 0,
                        $urandom_range(
                            42, 22
                        ),
                        methods[n%20],
                        0,
                        n[0],
                        (mix_lists.size() > 0) ? mix_lists[n%mix_lists.size()] : 31
                        ));
          n++;
        end
      end
    end
    mix.shuffle();
  endfunction

  // Where the cycles of batches two to five go: issue turns of each slot by
  // cause, the upstream cause of a turn with nothing to issue, the parts of a
  // dense 32x32 job's residence, and the mean residence against the window
  function automatic string percent(longint part, longint whole);
    /*verilator no_inline_task*/
    return $sformatf("%.1f%%", whole > 0 ? 100.0 * real'(part) / real'(whole) : 0.0);
  endfunction

  task automatic report_breakdown(dtq_tb_job jobs[$]);
    /*verilator no_inline_task*/
    localparam int Parts = 7;
    string turn_names[TurnCauses] = '{
        "position issued",
        "set-up issued",
        "nothing issued, a block with positions left (request, tile or pages)",
        "nothing issued, every block held is past its last position (loop or traceback queue)",
        "nothing issued, both entries free"
    };
    string idle_names[IdleCauses] = '{
        "both entries hold blocks past their last position",
        "a block input and not yet dispatched (dispatch latency, in-order dispatch or ring space)",
        "every block input dispatched, an accepted job's block still coming in, window full",
        "every block input dispatched, an accepted job's block still coming in, window not full",
        "every job dispatched and the 32-job window full",
        "window not full and the descriptor port not ready",
        "every job dispatched and the source with nothing to send",
        "every job dispatched and the source transferring"
    };
    string part_names[Parts] = '{
        "descriptor to last input beat",
        "last input beat to dispatch",
        "dispatch to first set-up",
        "first set-up to first position",
        "loop, first to last position",
        "last position to traceback hand-off",
        "hand-off to metric beat"
    };
    longint total[TurnCauses];
    longint turns_all = 0;
    longint part_sum[Parts];
    longint part_min[Parts];
    longint part_max[Parts];
    longint residence_sum = 0;
    longint size_sum[int];
    int size_count[int];
    int dense = 0;
    int count = 0;
    real mean;
    real occupancy;
    string text;

    // Issue turns per slot
    foreach (total[c]) total[c] = 0;
    for (int l = 0; l < NumLanes; l++)
      for (int s = 0; s < NumSlots; s++) begin
        longint slot_turns = 0;
        foreach (total[c]) slot_turns += env.probe.turns[l][s][c];
        text = "";
        foreach (total[c]) begin
          total[c] += env.probe.turns[l][s][c];
          text = {text, $sformatf(" %s", percent(env.probe.turns[l][s][c], slot_turns))};
        end
        turns_all += slot_turns;
        $display(
            "NOTE: breakdown, %s, %0d turns: position, set-up, positions left, past last position, both entries free%s",
            slot_name(l, s), slot_turns, text);
      end
    foreach (total[c]) begin
      real least = 100.0;
      real most = 0.0;
      for (int l = 0; l < NumLanes; l++)
      for (int s = 0; s < NumSlots; s++) begin
        longint slot_turns = 0;
        real    share;
        foreach (total[k]) slot_turns += env.probe.turns[l][s][k];
        share = slot_turns > 0 ? 100.0 * real'(env.probe.turns[l][s][c]) / real'(slot_turns) : 0.0;
        if (share < least) least = share;
        if (share > most) most = share;
      end
      $display("NOTE: breakdown, all 12 slots, %s: %s of %0d turns, slots from %.1f%% to %.1f%%",
               turn_names[c], percent(total[c], turns_all), turns_all, least, most);
    end
    $display(
        "NOTE: breakdown, %0d records issued off their slot's turn by cycle parity (the turn counts are exact only at 0)",
        env.probe.phase_misses);

    // Upstream cause of the turns with nothing to issue
    for (int k = 0; k < 2; k++) begin
      longint idle_all = 0;
      string  what;
      if (k == 0) what = "both entries free";
      else what = "only blocks past their last position";
      foreach (idle_names[c]) idle_all += env.probe.idle_cause[k][c];
      text = "";
      foreach (idle_names[c])
      if (env.probe.idle_cause[k][c] != 0)
        text = {
          text, $sformatf(", %s %s", idle_names[c], percent(env.probe.idle_cause[k][c], idle_all))
        };
      $display("NOTE: breakdown, first upstream cause of the %0d turns with %s%s", idle_all, what,
               text);
    end
    $display(
        "NOTE: breakdown, since reset: %0d descriptors accepted, %0d blocks input, %0d dispatches seen as block entries turning busy",
        env.probe.jobs_accepted, env.probe.jobs_input, env.probe.jobs_dispatched);
    occupancy = env.probe.window_cycles > 0 ?
        real'(env.probe.window_sum) / real'(env.probe.window_cycles) : 0.0;
    $display(
        "NOTE: breakdown, job window over %0d cycles, counted as descriptors accepted less metric beats: mean %.2f jobs, most %0d, 32 or more in %s of cycles (33 is a 33rd descriptor waiting in the input register)",
        env.probe.window_cycles, occupancy, env.probe.window_most, percent(
        env.probe.window_full_cycles, env.probe.window_cycles));

    // Residence parts of the dense 32x32 jobs
    foreach (part_sum[i]) begin
      part_sum[i] = 0;
      part_min[i] = 0;
      part_max[i] = 0;
    end
    foreach (jobs[i]) begin
      dtq_tb_job job = jobs[i];
      longint    marks         [Parts+1];
      int        size;
      if (job.met_cycle < 0 || job.accept_cycle < 0) continue;
      residence_sum += job.met_cycle - job.accept_cycle;
      count++;
      size = 8 * int'(job.desc.log2w) + int'(job.desc.log2h);
      if (!size_sum.exists(size)) begin
        size_sum[size]   = 0;
        size_count[size] = 0;
      end
      size_sum[size] += job.met_cycle - job.accept_cycle;
      size_count[size]++;
      if (!job.dense_32x32()) continue;
      marks = '{
          job.accept_cycle,
          job.last_coef_cycle,
          job.dispatch_cycle,
          job.first_setup_cycle >= 0 ? job.first_setup_cycle : env.probe.first_position(job),
          env.probe.first_position(job),
          job.last_pos_cycle,
          job.tb_push_cycle,
          job.met_cycle
      };
      if (marks[1] < 0 || marks[2] < 0 || marks[4] < 0 || marks[5] < 0 || marks[6] < 0) begin
        $display(
            "NOTE: breakdown, %s left out, its input, dispatch, loop or hand-off not seen on the probes",
            job.name());
        continue;
      end
      for (int p = 0; p < Parts; p++) begin
        longint part = marks[p+1] - marks[p];
        if (dense == 0 || part < part_min[p]) part_min[p] = part;
        if (dense == 0 || part > part_max[p]) part_max[p] = part;
        part_sum[p] += part;
      end
      dense++;
    end
    if (dense > 0)
      for (int p = 0; p < Parts; p++)
        $display(
            "NOTE: breakdown, dense 32x32 residence over %0d jobs, %s: mean %.1f, least %0d, most %0d cycles",
            dense,
            part_names[p],
            real'(part_sum[p]) / real'(dense),
            part_min[p],
            part_max[p]
        );
    if (count == 0) return;

    // Mean residence by size. By Little's law a size's share of the
    // job-cycles is its share of the window.
    foreach (size_sum[k])
      $display(
          "NOTE: breakdown, residence of the %0dx%0d jobs (%0d jobs): mean %.1f cycles, %s of the window's job-cycles",
          1 << (k / 8),
          1 << (k % 8),
          size_count[k],
          real'(size_sum[k]) / real'(size_count[k]),
          percent(
              size_sum[k], residence_sum
          )
      );

    // The window holds 32 jobs, and by Little's law the jobs held on average
    // equal the job rate times the mean residence. The mix averages 288
    // coefficients a job, so 4.0 a cycle is one job every 72 cycles, and 32
    // jobs held allow a mean residence of at most 32 x 72 = 2,304 cycles.
    mean = real'(residence_sum) / real'(count);
    $display(
        "NOTE: breakdown, mean residence of all %0d jobs of batches two to five, descriptor to metric beat: %.1f cycles against 32 x 72 = 2,304 at 4.0; a full window of 32 jobs then bounds throughput at 32 x 288 / %.1f = %.3f coefficients per cycle",
        count, mean, mean, 32.0 * 288.0 / mean);
    if (env.probe.window_cycles > 0)
      $display(
          "NOTE: breakdown, Little's law check: %0d jobs in %0d cycles times %.1f cycles mean residence gives %.2f jobs held, measured %.2f",
          count,
          env.probe.window_cycles,
          mean,
          real'(count) / real'(env.probe.window_cycles) * mean,
          occupancy
      );
  endtask

  // Six batches back to back, every output ready 90% of cycles. Streams are
  // in issue order, so the output of batches two to five lies between the
  // last beats of the first and fifth batches, with the sixth queued behind
  // them. That gives the sustained figure without the fill and the drain.
  task automatic test_throughput(bit lists = 0);
    localparam int Batches = 6;
    dtq_tb_job batch           [Batches] [$];
    longint    coefs           [Batches];
    longint    last_beat       [Batches];
    longint    start;
    longint    finish;
    longint    measured;
    longint    total;
    real       sustained;
    real       lowest;
    real       overall;
    int        lowest_batch;
    longint    residence_sum;
    longint    residence_min;
    longint    residence_max;
    int        residence_count;
    dtq_tb_job measured_jobs   [      $];
    if (lists) begin
      if (!lists_present) begin
        dtq_tb_log::error("table_image_b10_lists.hex not found, no scaling lists to run");
        return;
      end
      bring_up(1, 11);
      nonflat_ids(env.sb.sets[1], mix_lists);
      if (mix_lists.size() == 0) begin
        dtq_tb_log::error("the image with scaling lists holds no non-flat list");
        return;
      end
      $display("NOTE: mix jobs take the %0d non-flat scaling lists of set 1 in turn",
               mix_lists.size());
    end else begin
      bring_up();
      mix_lists = {};
    end
    void'(issue(ProfileDense, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.set_ready(ReadyNinety);
    total = 0;
    for (int b = 0; b < Batches; b++) begin
      dtq_tb_job mix[$];
      build_mix(mix);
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

    // Turn counts cover batches two to five, from the first batch's last beat
    // to the fifth's, to within a cycle at each end. A job is complete at its
    // last beat over the three streams, the batch's last beat for its last job.
    while (!batch[0][$].completed && tb_if.cycle < max_cycles) @(negedge clk);
    env.probe.breakdown_on = 1;
    while (!batch[4][$].completed && tb_if.cycle < max_cycles) @(negedge clk);
    env.probe.breakdown_on = 0;
    env.wait_idle(1500000);
    finish = 0;
    foreach (env.sinks[i])
      if (env.sinks[i].last_beat_cycle > finish) finish = env.sinks[i].last_beat_cycle;
    for (int b = 0; b < Batches; b++) last_beat[b] = batch[b][$].last_cycle;

    // Batches two to five together, and each of them alone
    measured = 0;
    for (int b = 1; b <= 4; b++) measured += coefs[b];
    sustained    = real'(measured) / real'(last_beat[4] - last_beat[0]);
    lowest       = 1.0e9;
    lowest_batch = 0;
    for (int b = 1; b <= 4; b++) begin
      real rate = real'(coefs[b]) / real'(last_beat[b] - last_beat[b-1]);
      $display(
          "NOTE: throughput of batch %0d alone, %0d coefficients in %0d cycles, %.3f per cycle",
          b + 1, coefs[b], last_beat[b] - last_beat[b-1], rate);
      if (rate < lowest) begin
        lowest       = rate;
        lowest_batch = b + 1;
      end
    end
    overall = real'(total) / real'(finish - start + 1);

    // One seed's figure varies by about 0.2, so tb-test holds the sum over
    // the seeds of the list to the target, and a seed alone is not held to it
    $display(
        "MEASURE: %s seed %0d, batches two to five: coefficients %0d, cycles %0d, rate %.3f; slowest batch %0d, rate %.3f",
        test_name, seed, measured, last_beat[4] - last_beat[0], sustained, lowest_batch, lowest);
    $display(
        "NOTE: all six batches, %0d coefficients from the first descriptor to the last beat in %0d cycles, %.3f per cycle; last coefficient beat accepted after %0d cycles",
        total, finish - start + 1, overall, env.src.last_beat_cycle - start + 1);

    // Residence of the dense 32x32 jobs of batches two to five
    residence_sum   = 0;
    residence_min   = 0;
    residence_max   = 0;
    residence_count = 0;
    for (int b = 1; b <= 4; b++)
      foreach (batch[b][i]) begin
        dtq_tb_job job = batch[b][i];
        longint    residence = job.met_cycle - job.accept_cycle;
        if (job.desc.log2w != 5 || job.desc.log2h != 5 || job.met_cycle < 0) continue;
        if (residence_count == 0 || residence < residence_min) residence_min = residence;
        if (residence > residence_max) residence_max = residence;
        residence_sum += residence;
        residence_count++;
      end
    if (residence_count > 0)
      $display(
          "NOTE: residence of a dense 32x32 job, descriptor acceptance to its metric beat, over %0d jobs of batches two to five: mean %0d, least %0d, most %0d cycles",
          residence_count,
          residence_sum / residence_count,
          residence_min,
          residence_max
      );

    measured_jobs = {};
    for (int b = 1; b <= 4; b++) foreach (batch[b][i]) measured_jobs.push_back(batch[b][i]);
    report_breakdown(measured_jobs);

    foreach (coefs[b])
      if (coefs[b] != 28800)
        dtq_tb_log::error($sformatf("batch %0d holds %0d coefficients, not 28,800", b + 1, coefs[b]
                          ));
  endtask

  // ===========================================================================
  // Block turnover tests
  // ===========================================================================
  // A slot must start its next block within TurnBound of its own issue turns
  // after the last position of the block before it, once that block has been
  // dispatched with its data in. A dispatch shows as its block entry turning
  // busy, and it and the block report (ReportLatency cycles after the last
  // input beat) must come DispatchMargin cycles before the last position to
  // leave time for the tile request.
  localparam int TurnBound = 2;
  localparam int DispatchMargin = 12;
  localparam int ReportLatency = 4;
  localparam int MethodCycle[4] = '{MethodDq, MethodSdh, MethodRdoq, MethodDz};
  localparam int ChainGroup = 1;

  function automatic longint now();
    /*verilator no_inline_task*/
    return longint'(tb_if.cycle);
  endfunction

  // Ids of the non-flat scaling lists of a set
  function automatic void nonflat_ids(dtq_tb_tables t, ref int ids[$]);
    /*verilator no_inline_task*/
    ids = {};
    if (t == null) return;
    for (int s = 0; s < NumScalingLists; s++) begin
      bit flat = (t.dc_value[s] == 16);
      for (int k = 0; k < 64; k++) if (t.weights[s][k] != 16) flat = 0;
      if (!flat) ids.push_back(s);
    end
  endfunction

  task automatic wait_started(dtq_tb_job job, int limit);
    longint deadline = now() + limit;
    while (job.first_pos_cycle < 0 && now() < deadline) @(negedge clk);
    if (job.first_pos_cycle < 0)
      dtq_tb_log::error($sformatf(
                        "no position of %s entered a loop in %0d cycles", job.name(), limit));
  endtask

  task automatic wait_positions(dtq_tb_job job, int count, int limit);
    longint deadline = now() + limit;
    while (job.positions < count && now() < deadline) @(negedge clk);
    if (job.positions < count)
      dtq_tb_log::error($sformatf(
                        "%s issued %0d positions in %0d cycles, expected %0d",
                        job.name(),
                        job.positions,
                        limit,
                        count
                        ));
  endtask

  // Dense 32x32 jobs, each of which holds its slot for about 2,048 cycles
  function automatic void issue_long(int count, ref dtq_tb_job jobs[$], input int set_id = 1,
                                     input int scaling_id = 31);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++)
    jobs.push_back(
        issue(
        ProfileDense, 5, 5, 0, 26 + i % 12, MethodCycle[i%4], 0, 1'(i % 2), scaling_id, 0, set_id));
  endfunction

  // 32x32 job coded in CG 0 alone: 64 result tiles, 16 loop positions
  function automatic dtq_tb_job issue_dc_only(int method);
    /*verilator no_inline_task*/
    dtq_tb_job job = new_job(ProfileZero, 5, 5, 0, 30, method);
    job.coef[0] = clamp16(3.0 * step_of(job.desc, 10));
    env.issuer.push(job);
    return job;
  endfunction

  function automatic string slot_name(int lane, int slot);
    /*verilator no_inline_task*/
    return $sformatf("lane %0d slot %0d", lane, slot);
  endfunction

  // ---------------------------------------------------------------------------
  // Layout shared by finish_queue and cancel_traceback_start. From an idle
  // design the first 32x32 takes a slot of its own. Ten dense jobs issued 300
  // cycles later take every other slot but the second slot of its lane, which
  // a 4x4 takes in between while the ring space of that lane equals the
  // others'. The caller then feeds a chain into that slot.
  // ---------------------------------------------------------------------------
  task automatic load_around(dtq_tb_job big, ref dtq_tb_job others[$]);
    wait_started(big, 6000);
    wait_cycles(300);
    issue_long(5, others);
    others.push_back(issue(ProfileDense, 2, 2, 0, 30, MethodRdoq));
    issue_long(5, others);
  endtask

  // Two finished blocks of one slot waiting behind a 32x32 traceback
  task automatic test_finish_queue();
    dtq_tb_job big;
    dtq_tb_job others      [$];
    dtq_tb_job chain       [$];
    int        lane;
    int        slot;
    int        in_slot = 0;
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);

    big = issue(ProfileDense, 5, 5, 0, 30, MethodDq);
    load_around(big, others);
    lane = big.lane;
    slot = 1 - big.slot;

    // 4x4 chain from about 160 cycles before the 32x32's last position. The
    // next job is issued once the last one has entered a loop, or after 60 cycles.
    wait_positions(big, 1024 - 80, 8000);
    for (int i = 0; i < 14; i++) begin
      dtq_tb_job job = issue(
          ProfileDense, 2, 2, (i % 3 == 1) ? 1 : 0, 24 + i, MethodCycle[i%4], 0, 1'(i % 2)
      );
      longint deadline = now() + 60;
      chain.push_back(job);
      while (job.first_pos_cycle < 0 && job.first_setup_cycle < 0 && now() < deadline)
      @(negedge clk);
    end
    env.wait_idle(200000);

    foreach (chain[i]) begin
      if (chain[i].lane == lane && chain[i].slot == slot) in_slot++;
      $display(
          "NOTE: finish_queue: chain %s in %s: descriptor %0d, block %0d, dispatch %0d, set-up %0d, loop %0d to %0d, traceback hand-off %0d",
          chain[i].name(), slot_name(chain[i].lane, chain[i].slot), chain[i].accept_cycle,
          chain[i].first_coef_cycle, chain[i].dispatch_cycle, chain[i].first_setup_cycle,
          chain[i].first_pos_cycle, chain[i].last_pos_cycle, chain[i].tb_push_cycle);
    end
    $display(
        "NOTE: finish_queue: %s in %s, loop positions at cycles %0d to %0d, traceback hand-off at %0d; %0d of %0d 4x4 jobs ran in %s",
        big.name(), slot_name(big.lane, big.slot), big.first_pos_cycle, big.last_pos_cycle,
        big.tb_push_cycle, in_slot, chain.size(), slot_name(lane, slot));
    for (int l = 0; l < NumLanes; l++)
      for (int s = 0; s < NumSlots; s++)
        if (env.probe.wait_first[l][s] >= 0)
          $display(
              "NOTE: finish_queue: %s held %0d finished blocks waiting for the traceback, two or more in %0d cycles, first at cycle %0d:%s",
              slot_name(
                  l, s
              ),
              env.probe.wait_most[l][s],
              env.probe.wait_cycles[l][s],
              env.probe.wait_first[l][s],
              env.probe.wait_text[l][s]
          );
    if (big.lane < 0 || big.tb_push_cycle < 0)
      dtq_tb_log::error(
          "finish_queue: the 32x32 was not seen in a loop or at its traceback hand-off");
    else if (env.probe.wait_first[lane][slot] < 0)
      dtq_tb_log::error($sformatf(
                        "finish_queue: two finished blocks of %s never waited together for the traceback, so the case was not reached",
                        slot_name(
                            lane, slot
                        )
                        ));
    else
      $display(
          "NOTE: finish_queue checked: two blocks of %s had passed their last positions and waited together for the traceback, and every job matched the model",
          slot_name(
              lane, slot
          )
      );
  endtask

  // Cancel of a 32x32 in its traceback while the other slot of
  // its lane starts a block. A stalled 4x4 at the head keeps every later job
  // uncommitted. The cancel follows the other slot's first block start after
  // the hand-off, and no sooner than a set delay into the traceback.
  task automatic test_cancel_traceback_start();
    int delays    [2] = '{64, 4};
    int cases = 0;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    for (int round = 0; round < 2; round++) begin
      dtq_tb_job   big;
      dtq_tb_job   others [$];
      dtq_tb_job   chain  [$];
      dtq_tb_job   start;
      dtq_metric_t metric;
      int          lane;
      int          slot;
      longint      push;
      bit          done;
      push = -1;
      done = 0;
      env.set_ready(ReadyStall);
      void'(issue(ProfileDense, 2, 2, 0, 30, MethodRdoq));
      big = issue(ProfileDense, 5, 5, 0, 28 + round, round ? MethodRdoq : MethodDq);
      load_around(big, others);
      lane = big.lane;
      slot = 1 - big.slot;
      wait_positions(big, 1024 - 100, 8000);
      fork
        for (int i = 0; i < 10 && !done; i++) begin
          dtq_tb_job job = issue(
              ProfileDense,
              3,
              3,
              (i % 3 == 2) ? 2 : 0,
              25 + 2 * i,
              MethodCycle[(i+round)%4],
              0,
              1'(i % 2)
          );
          longint deadline = now() + 150;
          chain.push_back(job);
          while (job.first_pos_cycle < 0 && job.first_setup_cycle < 0 && now() < deadline && !done)
          @(negedge clk);
        end
        begin
          longint deadline = now() + 6000;
          while (big.tb_push_cycle < 0 && now() < deadline) @(negedge clk);
          push  = big.tb_push_cycle;
          start = null;
          if (push >= 0) begin
            while (now() < push + 230) begin
              start = env.probe.start_after(lane, slot, push);
              if (start != null && now() >= push + delays[round]) break;
              @(negedge clk);
            end
          end
          if (push >= 0 && start != null && now() < push + 230) begin
            env.issuer.cancel(big.desc.tag, big, 0, 0);
            while (!big.cancel_sent && now() < push + 300) @(negedge clk);
            $display(
                "NOTE: cancel_traceback_start round %0d: %s handed to the traceback at cycle %0d in %s; %s started in %s at cycle %0d; cancel taken at cycle %0d, %0d cycles into the traceback",
                round, big.name(), push, slot_name(big.lane, big.slot), start.name(), slot_name(
                lane, slot), env.probe.first_position(start), big.cancel_cycle,
                big.cancel_cycle - push);
            if (!big.cancel_sent || big.cancel_cycle >= push + 256)
              dtq_tb_log::error(
                  $sformatf(
                  "cancel_traceback_start: cancel of %s not taken within its traceback", big.name()
                  ));
            else cases++;
          end else begin
            dtq_tb_log::error($sformatf(
                              "cancel_traceback_start round %0d: no block started in %s during the traceback of %s (hand-off at %0d), so the case was not reached",
                              round,
                              slot_name(
                                  lane, slot
                              ),
                              big.name(),
                              push
                              ));
          end
          done = 1;
        end
      join
      wait_cycles(300);
      env.set_ready(ReadyNinety);
      env.wait_idle(300000);
      metric = dtq_tb_scoreboard::unpack_metric(big.got_metric);
      if (big.cancel_sent && (!big.met_done || metric.status != StatusCancelled ||
                              big.lvl_beats != 0 || big.rec_beats != 0))
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_start: %s ended with status %0d, %0d level and %0d recon beats",
                          big.name(),
                          metric.status,
                          big.lvl_beats,
                          big.rec_beats
                          ));
    end
    if (cases == 2)
      $display(
          "NOTE: cancel_traceback_start checked: two 32x32 jobs cancelled in their traceback while the other slot of the lane started a block, each completed with one cancelled metric beat, and every other job matched the model"
      );
  endtask

  // A small job must go to an idle lane, not behind a 32x32.
  // Dense 32x32 jobs take ten slots. The sixth and twelfth jobs and one more
  // are 32x32 jobs coded in CG 0 alone, which pass through their lane at once
  // and leave it idle with the least free ring space, so a dispatch by ring
  // space would put the small jobs behind a 32x32.
  task automatic test_dispatch_free_first();
    dtq_tb_job jobs      [$];
    dtq_tb_job quick     [2];
    bit        idle_slot [2] [NumLanes] [NumSlots];
    dtq_tb_job busy      [2] [NumLanes] [NumSlots];
    int        free_tiles[2] [NumLanes];
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    for (int i = 0; i < 12; i++) begin
      if (i == 5 || i == 11) jobs.push_back(issue_dc_only(MethodCycle[i%4]));
      else jobs.push_back(issue(ProfileDense, 5, 5, 0, 26 + i, MethodCycle[i%4], 0, 1'(i % 2)));
    end
    jobs.push_back(issue_dc_only(MethodRdoq));
    foreach (jobs[i]) wait_started(jobs[i], 4000);
    while (jobs[$].last_pos_cycle < 0 && now() < jobs[$].first_pos_cycle + 400) @(negedge clk);

    for (int k = 0; k < 2; k++) begin
      bit    any_idle;
      bit    any_busy;
      string lanes;
      any_idle = 0;
      any_busy = 0;
      lanes    = "";
      quick[k] = issue(ProfileDense, 2, k == 0 ? 2 : 3, 0, 30 + k, MethodCycle[k]);

      // State of the lanes when the job's block is in, just before its dispatch
      while (quick[k].last_coef_cycle < 0 && now() < quick[k].accept_cycle + 2000) @(negedge clk);
      for (int l = 0; l < NumLanes; l++) begin
        free_tiles[k][l] = RingTiles;
        foreach (env.sb.jobs[i])
        if (!env.sb.jobs[i].completed && env.sb.jobs[i].lane == l)
          free_tiles[k][l] -= env.sb.jobs[i].tiles;
        for (int s = 0; s < NumSlots; s++) begin
          dtq_tb_job job;
          idle_slot[k][l][s] = env.probe.running(l, s, job) == 0;
          busy[k][l][s] = (job != null && job.dense_32x32() && job.count - job.positions > 64) ?
              job : null;
          any_idle |= idle_slot[k][l][s];
          any_busy |= busy[k][l][s] != null;
        end
        lanes = {
          lanes,
          $sformatf(
              " lane %0d: slots %s%s, ring %0d free;",
              l,
              idle_slot[k][l][0] ? "idle" : "busy",
              idle_slot[k][l][1] ? "/idle" : "/busy",
              free_tiles[k][l]
          )
        };
      end
      $display("NOTE: dispatch_free_first: at the block of %s (cycle %0d):%s", quick[k].name(),
               quick[k].last_coef_cycle, lanes);
      if (!any_idle || !any_busy)
        dtq_tb_log::error($sformatf(
                          "dispatch_free_first: no idle slot beside a busy 32x32 when %s was dispatched, so the case was not reached",
                          quick[k].name()
                          ));
      wait_started(quick[k], 3000);
      if (quick[k].lane >= 0) begin
        $display("NOTE: dispatch_free_first: %s ran in %s, first position at cycle %0d",
                 quick[k].name(), slot_name(quick[k].lane, quick[k].slot),
                 env.probe.first_position(quick[k]));
        if (any_idle && !idle_slot[k][quick[k].lane][quick[k].slot])
          dtq_tb_log::error($sformatf(
                            "dispatch_free_first: %s went to %s, which was running a block, while an idle slot was free",
                            quick[k].name(),
                            slot_name(
                                quick[k].lane, quick[k].slot
                            )
                            ));
      end
    end
    env.wait_idle(200000);

    // Behind a 32x32 means in its slot after its last position
    for (int k = 0; k < 2; k++) begin
      dtq_tb_job job = quick[k];
      if (job.lane < 0) continue;
      if (busy[k][job.lane][job.slot] != null && env.probe.first_position(
              job
          ) > busy[k][job.lane][job.slot].last_pos_cycle)
        dtq_tb_log::error($sformatf(
                          "dispatch_free_first: %s waited behind %s in %s (first position %0d, 32x32 last position %0d)",
                          job.name(),
                          busy[k][job.lane][job.slot].name(),
                          slot_name(
                              job.lane, job.slot
                          ),
                          env.probe.first_position(
                              job
                          ),
                          busy[k][job.lane][job.slot].last_pos_cycle
                          ));
    end
    $display(
        "NOTE: dispatch_free_first checked: each small job went to a slot that was idle when its block came in, never behind a running 32x32, and every job matched the model");
  endtask

  // ---------------------------------------------------------------------------
  // Chains in one slot. Eleven dense 32x32 jobs take every slot but one, then
  // a chain runs in the slot left free. Job k+2 of the chain is issued six
  // cycles after job k has passed its last position, so the slot holds its
  // next block while it runs one and is the slot that frees first.
  // ---------------------------------------------------------------------------
  task automatic run_chain(ref dtq_tb_job chain[$], input int set_id, input int scaling_id);
    dtq_tb_job bigs[$];
    issue_long(11, bigs, set_id, scaling_id);
    foreach (chain[k]) begin
      chain[k].group = ChainGroup;
      if (k >= 2) begin
        longint deadline = now() + 4000;
        while (chain[k-2].last_pos_cycle < 0 && now() < deadline) @(negedge clk);
        wait_cycles(6);
      end
      env.issuer.push(chain[k]);
    end
    env.wait_idle(400000);
  endtask

  // Consecutive chain jobs that ran one after the other in one slot
  function automatic int adjacent_pairs(ref dtq_tb_job chain[$]);
    /*verilator no_inline_task*/
    int pairs = 0;
    for (int k = 1; k < chain.size(); k++) begin
      dtq_tb_job prev = chain[k-1];
      dtq_tb_job next = chain[k];
      if (prev.lane < 0 || prev.lane != next.lane || prev.slot != next.slot) continue;
      foreach (env.probe.started[prev.lane][prev.slot][i])
      if (env.probe.started[prev.lane][prev.slot][i] == prev &&
            i + 1 < env.probe.started[prev.lane][prev.slot].size() &&
            env.probe.started[prev.lane][prev.slot][i+1] == next)
        pairs++;
    end
    return pairs;
  endfunction

  // Chains in one slot that alternate method, transform skip, QP
  // and scaling list, on the set with non-flat lists
  task automatic test_chain_alternate();
    int lists     [$];
    int qps       [6] = '{22, 37, 30, 42, 26, 34};
    int sizes     [4]                             [2] = '{'{2, 2}, '{3, 3}, '{2, 3}, '{3, 2}};
    int total = 0;
    int pairs = 0;
    if (!lists_present) begin
      dtq_tb_log::error("table_image_b10_lists.hex not found, no scaling lists to run");
      return;
    end
    bring_up(2, 11);
    nonflat_ids(env.sb.sets[2], lists);
    if (lists.size() == 0) begin
      dtq_tb_log::error("the image with scaling lists holds no non-flat list");
      return;
    end
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, lists[0], 1, 2));
    env.wait_idle(20000);
    for (int wave = 0; wave < 2; wave++) begin
      dtq_tb_job chain[$];
      for (int i = 0; i < 21; i++) begin
        int              n = 21 * wave + i;
        int              size = (n + n / 4) % 4;
        bit              ts = (n + n / 4) % 2;
        int              scaling_id = (n % 3 == 2) ? 31 : lists[(n+n/3)%lists.size()];
        int              comp = (n % 5 == 3) ? 1 + (n / 5) % 2 : 0;
        dtq_tb_profile_e profile = (n % 7 == 6) ? ProfileRandom : ProfileDense;
        chain.push_back(new_job(
                        profile,
                        sizes[size][0],
                        sizes[size][1],
                        comp,
                        qps[n%6],
                        MethodCycle[n%4],
                        ts,
                        1'(n % 2),
                        scaling_id,
                        0,
                        2
                        ));
      end
      run_chain(chain, 2, lists[wave%lists.size()]);
      total += chain.size() - 1;
      pairs += adjacent_pairs(chain);
      foreach (chain[k])
      if (chain[k].lane < 0)
        dtq_tb_log::error($sformatf("chain_alternate: %s never seen in a loop", chain[k].name()));
    end
    $display(
        "NOTE: chain_alternate: %0d of %0d consecutive chain pairs ran back to back in one slot",
        pairs, total);
    if (2 * pairs < total)
      dtq_tb_log::error($sformatf(
                        "chain_alternate: only %0d of %0d chain pairs ran back to back in one slot, so the case was not reached",
                        pairs,
                        total
                        ));
    else
      $display(
          "NOTE: chain_alternate checked: %0d chain jobs alternating DQ, SDH, RDOQ and DZ, transform skip, QP and scaling list ran back to back in one slot, and every job matched the model",
          total + 2
      );
  endtask

  // Residence of a dense 32x32 job in an idle design, event by event
  localparam int EntryBudget = 8;
  localparam int ExitBudget = 200;

  // Steps of a job's residence, from the descriptor transfer to the metric beat
  localparam int unsigned ResidenceSteps = 9;

  string residence_steps[ResidenceSteps] = '{
      "descriptor accepted",
      "first input beat",
      "last input beat",
      "first loop position",
      "last loop position",
      "traceback hand-off",
      "first level beat",
      "last level beat",
      "metric beat"
  };

  function automatic void residence_marks(dtq_tb_job job, output longint marks[ResidenceSteps]);
    marks = '{
        job.accept_cycle,
        job.first_coef_cycle,
        job.last_coef_cycle,
        job.first_pos_cycle,
        job.last_pos_cycle,
        job.tb_push_cycle,
        job.first_lvl_cycle,
        job.last_lvl_cycle,
        job.met_cycle
    };
  endfunction

  // Intervals of one job's residence, held to the entry and exit budgets.
  // Returns 0, with an error, when a step of the job was not observed.
  function automatic bit check_residence(string name, dtq_tb_job job, output longint entry,
                                         output longint exit_cycles);
    /*verilator no_inline_task*/
    longint marks[ResidenceSteps];
    residence_marks(job, marks);
    entry       = -1;
    exit_cycles = -1;
    for (int i = 1; i < ResidenceSteps; i++)
    if (marks[i] < 0) begin
      dtq_tb_log::error($sformatf("%s: %s not observed, %s", name, residence_steps[i], job.name()));
      return 0;
    end
    entry       = marks[3] - marks[2];
    exit_cycles = marks[8] - marks[4];
    $display(
        "NOTE: %s intervals: input %0d, last input beat to first loop position %0d, loop %0d, last position to traceback hand-off %0d, hand-off to first level beat %0d, level beats %0d, last level beat to metric beat %0d",
        name, marks[2] - marks[1] + 1, entry, marks[4] - marks[3] + 1, marks[5] - marks[4],
        marks[6] - marks[5], marks[7] - marks[6] + 1, marks[8] - marks[7]);
    if (entry > EntryBudget)
      dtq_tb_log::error($sformatf(
                        "%s: first loop position %0d cycles after the last input beat, budget %0d",
                        name,
                        entry,
                        EntryBudget
                        ));
    if (exit_cycles > ExitBudget)
      dtq_tb_log::error($sformatf(
                        "%s: metric beat %0d cycles after the last loop position, budget %0d",
                        name,
                        exit_cycles,
                        ExitBudget
                        ));
    return 1;
  endfunction

  // Arrival phases of a dense job. Each lane gives its two slots issue turns
  // on alternate cycles, so a job ready off its slot's turn waits one cycle.
  // Every residence job therefore runs once accepted on an even cycle and
  // once on an odd one, and the budgets hold the worse of the two.
  localparam int unsigned ArrivalPhases = 2;

  // Quiet gap, then the next descriptor on the given cycle parity
  task automatic wait_arrival_phase(int phase);
    wait_cycles(100);
    if (int'(tb_if.cycle % ArrivalPhases) != phase) wait_cycles(1);
  endtask

  // Both phases must have been measured, one descriptor on each parity
  function automatic void check_arrival_phases(string name, longint accepts[ArrivalPhases]);
    if (accepts[0] < 0 || accepts[1] < 0 || (accepts[1] - accepts[0]) % ArrivalPhases == 0)
      dtq_tb_log::error($sformatf(
                        "%s: descriptors accepted in cycles %0d and %0d, not one on each phase",
                        name,
                        accepts[0],
                        accepts[1]
                        ));
  endfunction

  task automatic test_residence_32x32();
    longint accepts          [ArrivalPhases] = '{-1, -1};
    longint worst_entry = -1;
    longint worst_exit = -1;
    bring_up();
    env.set_ready(ReadyAlways);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);

    for (int phase = 0; phase < ArrivalPhases; phase++) begin
      dtq_tb_job job;
      longint    entry;
      longint    exit_cycles;
      longint    marks       [ResidenceSteps];
      string     text = "";
      wait_arrival_phase(phase);
      job = issue(ProfileDense, 5, 5, 0, 30, MethodDq);
      env.wait_idle(20000);
      accepts[phase] = job.accept_cycle;
      residence_marks(job, marks);
      if (job.accept_cycle < 0)
        dtq_tb_log::error($sformatf(
                          "residence_32x32 phase %0d: descriptor accepted not observed", phase));
      foreach (marks[i])
      text = {text, $sformatf("%s %0d, ", residence_steps[i], marks[i] - job.accept_cycle)};
      $display(
          "NOTE: residence of a dense 32x32 DQ job in an idle design, phase %0d (accepted in cycle %0d), cycles after the descriptor transfer: %smetric beat is the residence",
          phase, job.accept_cycle, text);
      if (!check_residence($sformatf("residence_32x32 phase %0d", phase), job, entry, exit_cycles))
        continue;
      $display(
          "MEASURE: residence_32x32 phase %0d, last input beat to first loop position %0d cycles (budget %0d), last loop position to metric beat %0d cycles (budget %0d), descriptor to metric beat %0d cycles",
          phase, entry, EntryBudget, exit_cycles, ExitBudget, job.met_cycle - job.accept_cycle);
      if (entry > worst_entry) worst_entry = entry;
      if (exit_cycles > worst_exit) worst_exit = exit_cycles;
    end

    check_arrival_phases("residence_32x32", accepts);
    $display(
        "MEASURE: residence_32x32 seed %0d, worse of both phases: last input beat to first loop position %0d cycles (budget %0d), last loop position to metric beat %0d cycles (budget %0d)",
        seed, worst_entry, EntryBudget, worst_exit, ExitBudget);
  endtask

  // ---------------------------------------------------------------------------
  // Residence of dense transform-skip 32x32 jobs
  // ---------------------------------------------------------------------------
  // One job of each method goes into an idle design with every output ready,
  // once on each arrival phase. Every method runs the transform-skip scalar
  // quantizer, and the figures are the worst of the eight jobs.
  task automatic test_residence_ts_32x32();
    int     methods                 [4] = '{MethodDz, MethodRdoq, MethodSdh, MethodDq};
    longint worst_exit = -1;
    int     worst_method = -1;
    longint worst_entry = -1;
    int     worst_entry_method = -1;
    bring_up();
    env.set_ready(ReadyAlways);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);

    foreach (methods[m]) begin
      longint accepts[ArrivalPhases] = '{-1, -1};
      for (int phase = 0; phase < ArrivalPhases; phase++) begin
        dtq_tb_job job;
        longint    entry;
        longint    exit_cycles;
        wait_arrival_phase(phase);
        job = issue(ProfileDense, 5, 5, 0, 30, methods[m], 1);
        env.wait_idle(20000);
        accepts[phase] = job.accept_cycle;
        if (!check_residence(
                $sformatf(
                    "residence_ts_32x32 method %0d phase %0d", methods[m], phase
                ),
                job,
                entry,
                exit_cycles
            ))
          continue;
        $display(
            "MEASURE: residence_ts_32x32 method %0d phase %0d, last loop position to metric beat %0d cycles (budget %0d), last input beat to first loop position %0d cycles (budget %0d), descriptor to metric beat %0d cycles",
            methods[m], phase, exit_cycles, ExitBudget, entry, EntryBudget,
            job.met_cycle - job.accept_cycle);
        if (exit_cycles > worst_exit) begin
          worst_exit   = exit_cycles;
          worst_method = methods[m];
        end
        if (entry > worst_entry) begin
          worst_entry        = entry;
          worst_entry_method = methods[m];
        end
      end
      check_arrival_phases($sformatf("residence_ts_32x32 method %0d", methods[m]), accepts);
    end

    $display(
        "MEASURE: residence_ts_32x32 seed %0d, most cycles from the last loop position to the metric beat %0d (method %0d), budget %0d",
        seed, worst_exit, worst_method, ExitBudget);
    $display(
        "MEASURE: residence_ts_32x32 seed %0d, most cycles from the last input beat to the first loop position %0d (method %0d), budget %0d",
        seed, worst_entry, worst_entry_method, EntryBudget);
  endtask

  // ---------------------------------------------------------------------------
  // Chains of 4x4 and 4x8 jobs in one slot while the other eleven hold two
  // blocks each. A 32x32 takes the first slot, and ChainLead cycles later
  // eleven more take the others. The first chain job then goes to the second
  // entry of the first slot, which frees first, and eleven 16x16 jobs fill the
  // second entries of the others, so the chain has that slot alone until the
  // later 32x32 jobs end. The second entries take 16x16 jobs because the 64
  // pages of the coefficient buffer hold at most 16 blocks of 32x32. A wave
  // stops at ChainJobs because the 23 jobs around the chain hold the rest of
  // the 32-job window until their loops end.
  // ---------------------------------------------------------------------------
  localparam int ChainLead = 800;
  localparam int ChainJobs = 9;
  localparam int ChainWaves = 4;
  localparam int ChainPairsLeast = 20;

  // Turns and records of the watched slot from cycle a to cycle b
  function automatic string slot_trace(longint a, longint b);
    /*verilator no_inline_task*/
    string text = "";
    foreach (env.probe.watch_log[i]) begin
      dtq_tb_turn_t t = env.probe.watch_log[i];
      dtq_tb_job    job;
      string        what;
      if (t.cycle < a || t.cycle > b) continue;
      if (!t.issued) begin
        text = {
          text,
          $sformatf(
              "\n  cycle %0d: turn, nothing issued, entries busy %b, %0d positions left",
              t.cycle,
              t.busy,
              t.left
          )
        };
        continue;
      end
      job = env.sb.job_of_id(t.job);
      if (t.setup) what = "set-up";
      else what = "position";
      if (!t.turn) what = {"off-turn ", what};
      if (job != null) what = {what, $sformatf(" record of tag %0d", job.desc.tag)};
      else what = {what, $sformatf(" record of job id %0d", t.job)};
      if (t.blk_first) what = {what, ", blk_first"};
      if (t.blk_last) what = {what, ", blk_last"};
      text = {text, $sformatf("\n  cycle %0d: %s", t.cycle, what)};
    end
    return text;
  endfunction

  task automatic test_chain_small();
    string  gap_names    [5] = '{"1 turn", "2 turns", "3 turns", "4 turns", "more than 4"};
    int     gaps         [5] = '{0, 0, 0, 0, 0};
    int     checked = 0;
    int     pairs = 0;
    int     count = 0;
    longint worst = -1;
    string  failure = "";
    string  text = "";
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);

    for (int wave = 0; wave < ChainWaves; wave++) begin
      dtq_tb_job first;
      dtq_tb_job longs                         [$];
      dtq_tb_job fills                         [$];
      dtq_tb_job chain                         [$];
      dtq_tb_job started                       [$];
      int        group = ChainGroup + 1 + wave;
      int        lane;
      int        slot;
      int        outside = 0;

      // Layout: one 32x32 ahead, eleven behind it, then the first chain job
      // and the second entries of the other slots
      first = issue(ProfileDense, 5, 5, 0, 26 + wave, MethodCycle[wave%4], 0, 1'(wave % 2));
      wait_started(first, 4000);
      if (first.lane < 0) return;
      lane                 = first.lane;
      slot                 = first.slot;
      env.probe.watch_log  = {};
      env.probe.open_first = {};
      env.probe.open_last  = {};
      env.probe.watch_slot = slot;
      env.probe.watch_lane = lane;
      wait_cycles(ChainLead);
      issue_long(11, longs);
      for (int i = 0; i < ChainJobs; i++) begin
        int n = ChainJobs * wave + i;
        chain.push_back(new_job(
                        ProfileDense,
                        2,
                        (n % 3 == 2) ? 3 : 2,
                        (n % 4 == 3) ? 1 : 0,
                        27 + n % 9,
                        MethodCycle[n%4],
                        0,
                        1'(n % 2)
                        ));
        chain[i].group = group;
      end
      env.issuer.push(chain[0]);
      for (int i = 0; i < 11; i++)
      fills.push_back(issue(ProfileDense, 4, 4, 0, 28 + i % 10, MethodCycle[(i+1)%4], 0, 1'(i % 2)
                      ));
      for (int i = 1; i < ChainJobs; i++) env.issuer.push(chain[i]);
      env.wait_idle(400000);
      env.probe.watch_lane = -1;
      count += chain.size();

      foreach (chain[i])
      if (chain[i].lane != lane || chain[i].slot != slot) begin
        string where = "no loop";
        if (chain[i].lane >= 0) where = slot_name(chain[i].lane, chain[i].slot);
        outside++;
        dtq_tb_log::error($sformatf(
                          "chain_small wave %0d: %s ran in %s, not in %s",
                          wave,
                          chain[i].name(),
                          where,
                          slot_name(
                              lane, slot
                          )
                          ));
      end

      // Consecutive blocks of the slot that are both chain jobs of this wave
      started = env.probe.started[lane][slot];
      for (int i = 1; i < started.size(); i++) begin
        dtq_tb_job prev = started[i-1];
        dtq_tb_job next = started[i];
        longint    a = prev.last_pos_cycle;
        longint    b = env.probe.first_position(next);
        longint    turns;
        bit        loaded;
        bit        full;
        int        bin;
        string     line;
        if (prev.group != group || next.group != group || a < 0 || b < 0) continue;
        pairs++;
        turns = (b - a + 1) / 2;
        loaded = next.dispatch_cycle >= 0 && next.dispatch_cycle + DispatchMargin <= a
            && next.last_coef_cycle >= 0 && next.last_coef_cycle + ReportLatency + DispatchMargin <= a;
        full = env.probe.others_full(a, b);
        line = $sformatf(
            "%s after %s in %s: last position at %0d, next first position at %0d, gap %0d turns, next dispatched at %0d, its last input beat at %0d",
            next.name(),
            prev.name(),
            slot_name(
                lane, slot
            ),
            a,
            b,
            turns,
            next.dispatch_cycle,
            next.last_coef_cycle
        );
        if (!loaded) begin
          $display(
              "NOTE: chain_small wave %0d pair not checked, next block dispatched or input too late: %s",
              wave, line);
          continue;
        end
        if (!full) begin
          $display("NOTE: chain_small wave %0d pair not checked, another slot had a free entry: %s",
                   wave, line);
          continue;
        end
        checked++;
        bin = turns <= 1 ? 0 : (turns >= 5 ? 4 : int'(turns) - 1);
        gaps[bin]++;
        if (turns > worst) worst = turns;
        $display("NOTE: chain_small wave %0d pair checked: %s", wave, line);
        if (turns > TurnBound && failure == "")
          failure = $sformatf(
              "%s; the slot's turns and records in between:%s", line, slot_trace(a + 1, b)
          );
      end
      $display("NOTE: chain_small wave %0d: %s in %s, %0d chain jobs, %0d outside the slot", wave,
               first.name(), slot_name(lane, slot), chain.size(), outside);
    end

    foreach (gaps[k]) text = {text, $sformatf(", %s %0d", gap_names[k], gaps[k])};
    $display("NOTE: chain_small: %s", env.probe.first_rule());
    $display(
        "NOTE: chain_small: a pair is checked when the next block's entry turned busy and its block report came at least %0d cycles before the previous block's last position and every other slot held two blocks from that position to the next first position",
        DispatchMargin);
    $display(
        "NOTE: chain_small: %0d chain pairs back to back in the slot, %0d checked, gaps%s; bound %0d turns",
        pairs, checked, text, TurnBound);
    $display("NOTE: chain_small: %0d 4x4 and 4x8 jobs in chains, every job compared with the model",
             count);
    if (checked < ChainPairsLeast)
      dtq_tb_log::error(
          $sformatf(
          "chain_small: only %0d pairs checked, at least %0d needed", checked, ChainPairsLeast));
    if (failure != "")
      dtq_tb_log::error($sformatf(
                        "chain_small: gap of %0d turns above the bound of %0d, first: %s",
                        worst,
                        TurnBound,
                        failure
                        ));
  endtask

  // A run of descriptors on consecutive cycles while the design has room
  task automatic check_run(ref dtq_tb_job run[$], input string what);
    int     stalls = 0;
    longint first_stall = -1;
    bit     done = 0;
    foreach (run[i]) env.issuer.push(run[i]);
    fork
      begin
        longint deadline = now() + 2000;
        while (run[$].accept_cycle < 0 && now() < deadline) @(negedge clk);
        done = 1;
      end
      while (!done) begin
        @(negedge clk);
        #1;
        if (tb_if.desc_valid && !tb_if.desc_ready) begin
          stalls++;
          if (first_stall < 0) first_stall = now();
        end
      end
    join
    for (int i = 1; i < run.size(); i++)
      if (run[i].accept_cycle != run[i-1].accept_cycle + 1)
        dtq_tb_log::error($sformatf(
                          "desc_back_to_back: %s: descriptor %0d taken at cycle %0d, the one before at %0d",
                          what,
                          i,
                          run[i].accept_cycle,
                          run[i-1].accept_cycle
                          ));
    if (stalls > 0)
      dtq_tb_log::error($sformatf(
                        "desc_back_to_back: %s: TREADY low in %0d cycles of the run, first at %0d",
                        what,
                        stalls,
                        first_stall
                        ));
    $display(
        "NOTE: desc_back_to_back: %s, %0d descriptors taken at cycles %0d to %0d, TREADY low in %0d cycles of the run",
        what, run.size(), run[0].accept_cycle, run[$].accept_cycle, stalls);
  endtask

  task automatic test_desc_back_to_back();
    dtq_tb_job run[$];
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    wait_cycles(20);

    // Twenty jobs of one page each, one of them an error job
    for (int i = 0; i < 20; i++)
      run.push_back(new_job(
                    ProfileRandom,
                    2 + i % 3,
                    2 + (i / 3) % 3,
                    (i == 9) ? 3 : i % 3,
                    24 + i,
                    MethodCycle[i%4],
                    0,
                    1'(i % 2)
                    ));
    check_run(run, "twenty jobs of one page, one a field error");
    env.wait_idle(200000);
    wait_cycles(20);

    // Sixteen dense 32x32 jobs, which take all 64 pages of the buffer
    run = {};
    for (int i = 0; i < 16; i++)
      run.push_back(new_job(ProfileDense, 5, 5, 0, 26 + i % 10, MethodCycle[i%4], 0, 1'(i % 2)));
    check_run(run, "sixteen dense 32x32 jobs taking every page");
    env.wait_idle(400000);
    $display(
        "NOTE: desc_back_to_back checked: both runs taken one descriptor per cycle with TREADY high throughout, and every job matched the model");
  endtask

  // Dense 16x16 into an idle lane, first input beat to last level out
  task automatic test_latency();
    dtq_tb_job job;
    longint    latency;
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
    /*verilator no_inline_task*/
    dtq_tb_rng       rng = new();
    dtq_tb_tables    t = env.sb.sets[set_id];
    int              low = -6 * (t.bit_depth - 8);
    int              comp;
    int              limit;
    int              log2w;
    int              log2h;
    int              qp;
    int              method;
    int              scaling_id;
    int              pick;
    bit              ts;
    bit              intra;
    dtq_tb_profile_e profile;
    dtq_tb_job       job;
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
    job = new(
        make_desc(
            env.new_tag(),
            log2w,
            log2h,
            comp,
            qp,
            intra,
            ts,
            scaling_id,
            method,
            slice_start,
            set_id
        )
    );
    job.block_seed = block_seed;
    fill_coefs(job, profile, t.bit_depth, rng);
    return job;
  endfunction

  // Seeded random blocks over every size, component, bit depth, QP, method,
  // list and profile, with random output backpressure. Each completed job is
  // written to the quality dump.
  task automatic test_quality();
    int           blocks;
    string        out;
    int           kinds     [$] = '{10, 8};
    dtq_tb_tables tables    [$];
    int           block = 0;
    int           slice = 0;
    int           result;
    int           readiness [4] = '{30, 55, 80, 95};
    longint       started;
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
    started                = longint'(tb_if.cycle);
    env.src.gap_percent    = 10;
    env.issuer.gap_percent = 5;
    while (block < blocks) begin
      int index = slice % tables.size();
      int set_id = index + 1;
      int length = 30 + $urandom_range(170);
      env.set_ready(ReadyRandom, readiness[$urandom_range(3)]);

      // The scoreboard binds at the transfer and the design at admission, so a
      // LOAD waits deadline every issued descriptor has left the input register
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
    /*verilator no_inline_task*/
    dtq_tb_job     job;
    dtq_tb_tables  sets          [3];
    dtq_tb_block_t model_recon;
    int            order         [$];
    int            expect_dz     [5] = '{6, 3, 8, 0, -2};
    int            errors_before;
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
    crosscheck_joint();
  endtask

  // Joint jobs of every mode and sign on the three joint images, through the
  // same checkers, with the joint block checked against its definition
  task automatic crosscheck_joint();
    /*verilator no_inline_task*/
    dtq_tb_tables sets          [6];
    int           errors_before;
    for (int s = 3; s <= 5; s++) begin
      sets[s] = make_set(s, ImageB10Joint + s - 3);
      if (!sets[s].joint) dtq_tb_log::error($sformatf("image of set %0d has no CbCr table", s));
      if (!env.sb.use_image(s, sets[s])) dtq_tb_log::error($sformatf("model refused image %0d", s));
      env.sb.sets[s] = sets[s];
    end
    for (int i = 0; i < 240; i++) begin
      int set_id = 3 + i % 3;
      bit intra = (i % 4 != 3);
      int joint = intra ? 1 + (i / 3) % 3 : JointMode2;
      bit ts = (i % 9 == 4);
      int low = (set_id == 5) ? 0 : -12;
      dtq_tb_job job = new_joint_job(
          (i % 5 == 0) ? ProfileFullScale : (i % 3 == 0) ? ProfileDense : ProfileRandom,
          $urandom_range(
              5, 2
          ),
          $urandom_range(
              5, 2
          ),
          joint,
          1'((i / 9) % 2),
          (i % 13 == 0) ? 63 : low + int'($urandom_range(
              63 - low
          )),
          (i / 2) % 4,
          ts,
          intra,
          31,
          0,
          set_id
      );
      if (!dtq_tb_model::job(job, set_id) || !dtq_tb_model::joint_block(job)) begin
        dtq_tb_log::error("model not linked");
        break;
      end
      if (job.exp_status != StatusOk) begin
        dtq_tb_log::error(
            $sformatf("model status %0d for a legal joint job, %s", job.exp_status, job.name()));
        continue;
      end
      errors_before = dtq_tb_log::errors;
      void'(dtq_tb_joint::check(job));
      job.got_level = job.exp_level;
      job.got_recon = job.exp_recon;
      for (int w = 0; w < MetricWords; w++) job.got_metric[32*w+:32] = job.exp_metric[w];
      job.lvl_beats = job.tiles;
      job.rec_beats = job.tiles;
      job.met_done  = 1;
      job.tables    = sets[set_id];
      job.bound     = 1;
      env.sb.joint_jobs++;
      env.sb.jobs.push_back(job);
      env.sb.try_complete(job);
      if (dtq_tb_log::errors != errors_before)
        $display("NOTE: checker disagreement on %s", job.name());
    end

    // Illegal joint descriptors must be field errors in the model: luma, Cr
    // with modes 1 and 2, Cb with mode 3, inter modes 1 and 3, comp 3, and a
    // set without the CbCr table
    for (int i = 0; i < 8; i++) begin
      int illegal_comp[8] = '{0, 2, 2, 1, 1, 1, 3, 1};
      int illegal_joint[8] = '{2, 1, 2, 3, 1, 3, 2, 2};
      bit intra = i != 4 && i != 5;
      int set_id = (i == 7) ? 1 : 3;
      dtq_tb_job job = new_job(
          ProfileRandom,
          3,
          3,
          illegal_comp[i],
          30,
          MethodRdoq,
          0,
          intra,
          31,
          0,
          set_id,
          -1,
          illegal_joint[i],
          1
      );
      void'(dtq_tb_model::job(job, set_id));
      if (job.exp_status != StatusFieldError)
        dtq_tb_log::error($sformatf(
                          "model status %0d for an illegal joint descriptor, field error expected, %s",
                          job.exp_status,
                          job.name()
                          ));
    end
  endtask

  // ===========================================================================
  // Dispatch ahead of the last input beat, page frees and the rate of CG 0
  // ===========================================================================
  // Blocks whose last tile decides the block summary, with the input paused
  // before that tile so that a dispatch ahead of the last beat sees only the
  // tiles before it. A short 8x8 ends with a length error after its pause.
  localparam int SummaryPause = 120;

  task automatic test_dispatch_early_block();
    int        qps       [6] = '{-12, 0, 12, 24, 36, 48};
    int        methods   [2] = '{MethodDq, MethodRdoq};
    dtq_tb_job watched   [$];
    int        ahead = 0;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.set_ready(ReadyNinety);

    // Small first tile, full-scale last tile
    foreach (qps[q])
      foreach (methods[m]) begin
        dtq_tb_job job = new_job(ProfileZero, 5, 5, 0, qps[q], methods[m], 0, 1'(q % 2));
        for (int k = 0; k < job.count; k++) begin
          int value = 90 + int'($urandom_range(20));
          job.coef[k] = shortint'($urandom_range(1) ? value : -value);
        end
        for (int y = 28; y < 32; y++)
        for (int x = 28; x < 32; x++) job.coef[y*32+x] = ((x + y) % 2) ? 16'sd32767 : -16'sd32767;
        job.pause_beat   = job.tiles - 1;
        job.pause_cycles = SummaryPause;
        env.issuer.push(job);
        watched.push_back(job);
      end

    // Only the last tile significant
    for (int i = 0; i < 4; i++) begin
      dtq_tb_job job = new_job(ProfileZero, 5, 5, 0, 22 + 5 * i, i < 2 ? MethodDq : MethodSdh);
      real       step = step_of(job.desc, 10);
      for (int y = 28; y < 32; y++)
      for (int x = 28; x < 32; x++)
      job.coef[y*32+x] = clamp16((x % 2 ? 1.0 : -1.0) * step * (1.5 + 0.25 * (y - 28)));
      job.pause_beat   = job.tiles - 1;
      job.pause_cycles = SummaryPause;
      env.issuer.push(job);
      watched.push_back(job);
    end

    // TLAST on beat 2 of an 8x8, after a pause, then a regular job
    foreach (methods[m]) begin
      dtq_tb_job job = new_job(ProfileDense, 3, 3, 0, 30, methods[m]);
      job.coef_beats   = 2;
      job.force_status = StatusLenError;
      job.pause_beat   = 1;
      job.pause_cycles = SummaryPause;
      env.issuer.push(job);
      void'(issue(ProfileDense, 3, 3, 0, 31, methods[m]));
    end
    env.wait_idle(200000);

    // A length error after dispatch abandons the job but is no cancel
    expect_cancel_counts(0, 0, "dispatch_early_block");

    // Blocks that the design dispatched during the pause
    foreach (watched[i])
      if (watched[i].dispatch_cycle >= 0 && watched[i].last_coef_cycle >= 0) begin
        if (watched[i].dispatch_cycle < watched[i].last_coef_cycle) ahead++;
        $display("NOTE: dispatch_early_block: %s dispatched %0d cycles after its last input beat",
                 watched[i].name(), watched[i].dispatch_cycle - watched[i].last_coef_cycle);
      end
    $display(
        "NOTE: dispatch_early_block: %0d of %0d paused 32x32 blocks dispatched before their last input beat",
        ahead, watched.size());
  endtask

  // A dense 32x32 into an idle lane while every other slot runs a 32x32, with
  // a 4x4 block right behind it. The 4x4 must take the lane's other slot,
  // not wait behind the 32x32.
  task automatic test_dispatch_unreported_slot();
    dtq_tb_job jobs            [$];
    dtq_tb_job big;
    dtq_tb_job follower;
    int        idle_lane = -1;
    int        others_busy = 0;
    bring_up();
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    for (int i = 0; i < 12; i++) begin
      if (i == 5 || i == 11) jobs.push_back(issue_dc_only(MethodCycle[i%4]));
      else jobs.push_back(issue(ProfileDense, 5, 5, 0, 26 + i, MethodCycle[i%4], 0, 1'(i % 2)));
    end
    foreach (jobs[i]) wait_started(jobs[i], 4000);
    while ((jobs[5].last_pos_cycle < 0 || jobs[11].last_pos_cycle < 0) &&
           now() < jobs[11].first_pos_cycle + 400)
      @(negedge clk);

    // Lane with both slots idle, and every other slot running
    for (int l = 0; l < NumLanes; l++) begin
      dtq_tb_job job;
      int        n = env.probe.running(l, 0, job) + env.probe.running(l, 1, job);
      if (n == 0 && idle_lane < 0) idle_lane = l;
      else others_busy += n;
    end
    if (idle_lane < 0 || others_busy < 2 * NumLanes - 2)
      dtq_tb_log::error($sformatf(
                        "dispatch_unreported_slot: idle lane %0d with %0d other slots running, so the case was not reached",
                        idle_lane,
                        others_busy
                        ));

    big      = issue(ProfileDense, 5, 5, 0, 30, MethodDq);
    follower = issue(ProfileDense, 2, 2, 0, 31, MethodRdoq);
    wait_started(big, 3000);
    wait_started(follower, 3000);
    $display(
        "NOTE: dispatch_unreported_slot: idle lane %0d; %s in %s, last input beat at %0d; %s in %s, first input beat at %0d, first position at %0d",
        idle_lane, big.name(), slot_name(big.lane, big.slot), big.last_coef_cycle, follower.name(),
        slot_name(follower.lane, follower.slot), follower.first_coef_cycle,
        env.probe.first_position(follower));
    if (follower.lane >= 0 && follower.lane == big.lane && follower.slot == big.slot)
      dtq_tb_log::error($sformatf(
                        "dispatch_unreported_slot: %s went behind %s in %s while the other slot was idle",
                        follower.name(),
                        big.name(),
                        slot_name(
                            big.lane, big.slot
                        )
                        ));
    env.wait_idle(200000);
  endtask

  // 8x8 blocks with CG 0 coded below a coded last CG, and with CG 0 zero
  // below a last position in CG 1, so that the rate must give CG 0 its
  // inferred group flag free of cost
  task automatic test_rate_cg0_flag();
    int        methods   [4] = '{MethodDq, MethodRdoq, MethodSdh, MethodDz};
    int        order     [$];
    dtq_tb_job jobs      [2]                                                [4] [$];
    int        reached   [2]                                                [4];
    string     text = "";
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.set_ready(ReadyNinety);
    scan_order(8, 8, order);
    for (int c = 0; c < 2; c++)
      for (int m = 0; m < 4; m++)
        for (int v = 0; v < 6; v++) begin
          dtq_tb_job job = new_job(ProfileZero, 3, 3, 0, 22 + 3 * v, methods[m], 0, 1'(v % 2));
          real       amplitude = step_of(job.desc, 10) * (1.3 + 0.4 * v);
          if (c == 0) begin
            job.coef[order[0]]  = clamp16(amplitude);
            job.coef[order[48]] = clamp16(v % 2 ? amplitude : -amplitude);
          end else begin
            job.coef[order[16+v%4]] = clamp16(v % 2 ? -amplitude : amplitude);
          end
          env.issuer.push(job);
          jobs[c][m].push_back(job);
        end
    env.wait_idle(100000);

    // Count the jobs whose levels took the intended shape
    foreach (reached[c, m]) begin
      reached[c][m] = 0;
      foreach (jobs[c][m][i]) begin
        dtq_tb_job job = jobs[c][m][i];
        int        coded               [4] = '{0, 0, 0, 0};
        for (int k = 0; k < 64; k++) if (job.got_level[order[k]] != 0) coded[k/16]++;
        if (c == 0 && coded[0] > 0 && coded[1] == 0 && coded[2] == 0 && coded[3] > 0)
          reached[c][m]++;
        if (c == 1 && coded[0] == 0 && coded[1] > 0 && coded[2] == 0 && coded[3] == 0)
          reached[c][m]++;
      end
      text = {text, $sformatf(" %0d", reached[c][m])};
      if (reached[c][m] == 0)
        dtq_tb_log::error($sformatf(
                          "rate_cg0_flag: no %s job of method %0d took its intended levels",
                          c ? "CG 1" : "CG 0 and CG 3",
                          methods[m]
                          ));
    end
    $display(
        "NOTE: rate_cg0_flag: jobs with the intended levels, CG 0 and 3 coded then only CG 1 coded, by method DQ, RDOQ, SDH, DZ:%s",
        text);
  endtask

  // Blocks whose levels are all zero must report R = 0 and J = D << 8
  task automatic test_rate_all_zero();
    string names[4] = '{
        "empty 4x4",
        "empty 32x32",
        "significant, all levels zero",
        "zero 8x8 transform skip"
    };
    dtq_tb_job jobs[4][$];
    int reached[4] = '{0, 0, 0, 0};
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.set_ready(ReadyNinety);
    for (int m = 0; m < 4; m++) begin
      jobs[0].push_back(issue(ProfileSubThreshold, 2, 2, m % 3, 30, m, 0, 1'(m % 2)));
      jobs[1].push_back(issue(ProfileSubThreshold, 5, 5, 0, 34, m, 0, 1'(m % 2)));
      jobs[3].push_back(issue(ProfileZero, 3, 3, m % 3, 30, m, 1, 1'(m % 2)));
    end

    // One coefficient at the last position of a large block, where the last
    // position costs most
    for (int i = 0; i < 16; i++) begin
      dtq_tb_job job = new_job(
          ProfileZero, 4 + i % 2, 4 + i % 2, 0, 37 + 3 * (i / 4), i % 2 ? MethodDq : MethodRdoq
      );
      real step = step_of(job.desc, 10);
      int order[$];
      scan_order(job.width, job.height, order);
      job.coef[order[job.count-1]] = clamp16((0.6 + 0.2 * (i % 4)) * step);
      env.issuer.push(job);
      jobs[2].push_back(job);
    end
    env.wait_idle(100000);

    foreach (jobs[c])
      foreach (jobs[c][i]) begin
        dtq_tb_job   job = jobs[c][i];
        dtq_metric_t metric = dtq_tb_scoreboard::unpack_metric(job.got_metric);
        if (!job.met_done || metric.status != StatusOk || metric.nonzero != 0) continue;
        reached[c]++;
        if (metric.rate != 0 || metric.cost != JW'(metric.distortion) << 8)
          dtq_tb_log::error($sformatf(
                            "rate_all_zero: %s with every level zero reports R %0d, D %0d, J %0d",
                            job.name(),
                            metric.rate,
                            metric.distortion,
                            metric.cost
                            ));
      end
    foreach (reached[c]) begin
      $display("NOTE: rate_all_zero: %s, %0d of %0d jobs with every level zero", names[c],
               reached[c], jobs[c].size());
      if (reached[c] == 0)
        dtq_tb_log::error($sformatf("rate_all_zero: no %s job ended with every level zero", names[c]
                          ));
    end
  endtask

  // Cancel of a 32x32 in its traceback once a survivor page has been read
  // and freed, while an older job is held on every stream and 16 more 32x32
  // jobs wait for pages. A page holds 256 stages, read in 64 cycles at four
  // stages per cycle and in 32 at eight.
  localparam int PageTraceback = 64;

  task automatic test_cancel_traceback_held();
    int confirmed = 0;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    for (int round = 0; round < 4; round++) begin
      dtq_tb_job   victim;
      dtq_tb_job   waiting    [$];
      dtq_metric_t metric;
      string       stage;
      bit          after_page;
      env.set_ready(ReadyStall);
      void'(issue(ProfileDense, 2, 2, 0, 30, MethodRdoq));
      victim = issue(ProfileDense, 5, 5, 0, 28 + round, round[0] ? MethodRdoq : MethodDq);
      for (int i = 0; i < 16; i++) waiting.push_back(issue(ProfileDense, 5, 5, 0, 30, MethodDq));
      cancel_in_traceback(victim, PageTraceback + 8 + 8 * round);
      wait_cycles(200);
      env.set_ready(ReadyNinety);
      env.wait_idle(300000);

      stage = cancel_stage(victim);
      after_page = victim.tb_push_cycle >= 0 &&
          victim.cancel_cycle >= victim.tb_push_cycle + PageTraceback;
      $display(
          "NOTE: cancel_traceback_held round %0d: %s handed to the traceback at cycle %0d, cancel taken at cycle %0d, stage %s",
          round, victim.name(), victim.tb_push_cycle, victim.cancel_cycle, stage);
      if (stage == "traceback" && after_page) confirmed++;
      metric = dtq_tb_scoreboard::unpack_metric(victim.got_metric);
      if (!victim.cancel_sent || !victim.met_done || metric.status != StatusCancelled ||
          victim.lvl_beats != 0 || victim.rec_beats != 0)
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_held: %s ended with status %0d, %0d level and %0d recon beats",
                          victim.name(),
                          metric.status,
                          victim.lvl_beats,
                          victim.rec_beats
                          ));
    end
    if (confirmed != 4)
      dtq_tb_log::error($sformatf(
                        "cancel_traceback_held: %0d of 4 cancels confirmed in a traceback after its first page",
                        confirmed
                        ));
  endtask

  // ===========================================================================
  // Joint Cb-Cr tests
  // ===========================================================================
  `include "dtq_tb_joint.svh"

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic bit has_scalar_variant(string name);
    /*verilator no_inline_task*/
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
    int    length = name.len();
    if (length > 7 && name.substr(length - 7, length - 1) == "_scalar") begin
      scalar_only = 1;
      base        = name.substr(0, length - 8);
      if (!has_scalar_variant(base)) begin
        dtq_tb_log::error($sformatf("test %s has no scalar variant", base));
        return;
      end
    end
    case (base)
      "smoke":                    test_smoke();
      "model_crosscheck":         test_model_crosscheck();
      "reg_access":               test_reg_access();
      "access_after_reset":       test_access_after_reset();
      "dz_offsets":               test_dz_offsets();
      "methods_random":           test_methods_random();
      "random_backpressure":      test_random_backpressure();
      "sizes_all":                test_sizes_all();
      "ts_sizes":                 test_ts_sizes();
      "qp_extremes":              test_qp_extremes();
      "gamma_sizes":              test_gamma_sizes();
      "sdh_span":                 test_sdh_span();
      "dense_32x32":              test_dense_32x32();
      "slot_sequence":            test_slot_sequence();
      "sparse_subthreshold":      test_sparse_subthreshold();
      "full_scale":               test_full_scale();
      "error_status":             test_error_status();
      "error_then_32":            test_error_then_32();
      "len_and_tid":              test_len_and_tid();
      "reset_mid_block":          run_reset_mid_block(0);
      "stale_tag_after_reset":    run_reset_mid_block(1);
      "cancel_early":             test_cancel_early();
      "cancel_first_valid":       test_cancel_first_valid();
      "cancel_traceback":         test_cancel_traceback();
      "table_two_loads":          test_table_two_loads();
      "table_slice_before_load":  test_table_slice_before_load();
      "table_axi_error":          test_table_axi_error();
      "table_swap_in_flight":     test_table_swap_in_flight();
      "table_swap_back":          test_table_swap_back();
      "table_unused_set":         test_table_unused_set();
      "table_load_fail_waiting":  test_table_load_fail_waiting();
      "table_load_other_waiting": test_table_load_other_waiting();
      "ts_sizes_all":             test_ts_sizes_all();
      "ts_qp":                    test_ts_qp();
      "ts_last_cg":               test_ts_last_cg();
      "ts_cancel":                test_ts_cancel();
      "ts_table_swap":            test_ts_table_swap();
      "reset_outputs_quiet":      test_reset_outputs_quiet();
      "quality":                  test_quality();
      "throughput":               test_throughput();
      "throughput_lists":         test_throughput(1);
      "finish_queue":             test_finish_queue();
      "cancel_traceback_start":   test_cancel_traceback_start();
      "dispatch_free_first":      test_dispatch_free_first();
      "chain_alternate":          test_chain_alternate();
      "residence_32x32":          test_residence_32x32();
      "residence_ts_32x32":       test_residence_ts_32x32();
      "chain_small":              test_chain_small();
      "desc_back_to_back":        test_desc_back_to_back();
      "dispatch_early_block":     test_dispatch_early_block();
      "dispatch_unreported_slot": test_dispatch_unreported_slot();
      "rate_cg0_flag":            test_rate_cg0_flag();
      "rate_all_zero":            test_rate_all_zero();
      "cancel_traceback_held":    test_cancel_traceback_held();
      "latency":                  test_latency();
      "irq_clear_event":          test_irq_clear_event();
      "cancel_tb_queued":         test_cancel_tb_queued();
      "lambda_saturation":        test_lambda_saturation();
      "cancel_metric_waiting":    test_cancel_metric_waiting();
      "dispatch_report_offer":    test_dispatch_report_offer();
      "soak_random":              test_soak_random();
      "cancel_traceback_sweep":   test_cancel_traceback_sweep();
      "len_error_counts":         test_len_error_counts();
      "len_error_with_desc":      test_len_error_with_desc();
      "len_error_with_cancel":    test_len_error_with_cancel();
      default: begin
        bit found;
        run_joint_test(name, found);
        if (!found) dtq_tb_log::error($sformatf("unknown test %s", name));
      end
    endcase
  endtask

  // CNT_JOBS_ERROR against the metric beats with an error status, once every
  // job has completed. A clear of the counter since the last reset leaves the
  // count unknown, because an event in the cycle of the clear is lost.
  task automatic check_jobs_error();
    logic  [31:0] count;
    string        reason = "";
    if (env.sb.accepted_jobs == 0) reason = "no descriptor was accepted";
    else if (tb_if.rst_n !== 1'b1) reason = "the design is in reset";
    else if (env.sb.outstanding() > 0 || env.issuer.pending > 0 || env.src.busy)
      reason = "jobs are outstanding";
    else if (env.apb.jobs_error_cleared) reason = "the counter was cleared";
    if (reason != "") begin
      $display("NOTE: CNT_JOBS_ERROR not checked at the end, %s", reason);
      return;
    end
    env.apb.read(RegCntJobsError, count);
    if (count != 32'(env.sb.error_beats))
      dtq_tb_log::error($sformatf(
                        "CNT_JOBS_ERROR %0d at the end, %0d metric beats with an error status",
                        count,
                        env.sb.error_beats
                        ));
    else
      $display(
          "NOTE: CNT_JOBS_ERROR %0d at the end equals the metric beats with an error status", count
      );
  endtask

  task automatic end_test(string reason);
    /*verilator no_inline_task*/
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
      fd            = $fopen({case_dir, "/table_image_b10_lists.hex"}, "r");
      lists_present = fd != 0;
      if (fd != 0) begin
        $fclose(fd);
        $readmemh({case_dir, "/table_image_b10_lists.hex"}, image_lists);
        lists_present = image_lists[0] == 32'h5451_5444;
      end
    end
    for (int j = 0; j < 3; j++) begin
      string file;
      int    fd;
      file             = {case_dir, "/", image_file(ImageB10Joint + j)};
      fd               = $fopen(file, "r");
      joint_present[j] = 0;
      if (fd != 0) begin
        $fclose(fd);
        case (j)
          0:       $readmemh(file, image_joint);
          1:       $readmemh(file, image_joint_p6);
          default: $readmemh(file, image_b8_joint);
        endcase
        joint_present[j] = image_word(ImageB10Joint + j, 0) == 32'h5451_5444;
      end
    end
    if (image_b10[0] != 32'h5451_5444 || image_b8[0] != 32'h5451_5444)
      dtq_tb_log::error("table images missing, run the image generator");
    dtq_tb_model::clear();

    env = new(tb_if);
    env.start();
    fork
      begin
        run_test(test_name);
        check_jobs_error();
        end_test("");
      end
      begin
        while (tb_if.cycle < max_cycles) @(posedge clk);
        end_test($sformatf("watchdog: test ran past %0d cycles", max_cycles));
      end
    join_any
  end

  // ===========================================================================
  // Directed tests for design cover points
  // ===========================================================================
  // Clearing writes to IRQ_STATUS run back to back while error jobs complete,
  // so that one of them meets a JOB_ERROR event in its cycle
  task automatic test_irq_clear_event();
    logic [31:0] value;
    int          started;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    started = env.sb.completed;
    for (int i = 0; i < 48; i++) void'(issue(ProfileRandom, 2, 2, 0, -20, MethodDz));
    for (int i = 0; i < 4000 && env.sb.completed < started + 48; i++)
      env.apb.write(RegIrqStatus, 32'h1F);
    env.wait_idle(100000);

    // A later event stays pending until a write of 1 clears it
    env.apb.write(RegIrqStatus, 32'h1F);
    void'(issue(ProfileRandom, 2, 2, 0, -20, MethodDz));
    env.wait_idle(20000);
    env.apb.read(RegIrqRaw, value);
    if (!value[4]) dtq_tb_log::error("irq_clear_event: JOB_ERROR not pending after an error job");
    env.apb.write(RegIrqStatus, 32'h10);
    env.apb.read(RegIrqRaw, value);
    if (value[4]) dtq_tb_log::error("irq_clear_event: JOB_ERROR still pending after its clear");
  endtask

  // Cancels of 32x32 blocks swept over the cycles between their last loop
  // position and their traceback hand-off, about 17 cycles in an idle lane,
  // so that some abandon finds the entry queued for the traceback. Outputs
  // are stalled behind a first job, so nothing is committed and every cancel
  // must be honoured.
  task automatic test_cancel_tb_queued();
    int queued = 0;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    for (int round = 0; round < 4; round++) begin
      dtq_tb_job jobs     [$];
      bit        sent     [$];
      int        left;
      longint    deadline;
      env.set_ready(ReadyStall);
      void'(issue(ProfileDense, 2, 2, 0, 30, MethodRdoq));
      for (int i = 0; i < 24; i++) begin
        jobs.push_back(issue(ProfileDense, 5, 5, 0, 30, round[0] ? MethodRdoq : MethodDq));
        sent.push_back(0);
      end
      left     = jobs.size();
      deadline = now() + 30000;
      while (now() < deadline && left > 0) begin
        @(negedge clk);
        foreach (jobs[j])
        if (!sent[j] && jobs[j].last_pos_cycle >= 0 &&
            now() >= jobs[j].last_pos_cycle + (j + 6 * round) % 24) begin
          env.issuer.cancel(jobs[j].desc.tag, jobs[j], 0, 0);
          sent[j] = 1;
          left--;
        end
      end
      env.set_ready(ReadyNinety);
      env.wait_idle(400000);
      foreach (jobs[j])
      if (sent[j]) begin
        dtq_metric_t metric = dtq_tb_scoreboard::unpack_metric(jobs[j].got_metric);
        if (jobs[j].cancel_cycle >= jobs[j].last_pos_cycle &&
            (jobs[j].tb_push_cycle < 0 || jobs[j].cancel_cycle < jobs[j].tb_push_cycle))
          queued++;
        if (!jobs[j].met_done || metric.status != StatusCancelled)
          dtq_tb_log::error($sformatf(
                            "cancel_tb_queued: %s cancelled after its loop ended with status %0d",
                            jobs[j].name(),
                            metric.status
                            ));
      end
    end
    $display("NOTE: cancel_tb_queued: %0d cancels taken between the last position and the hand-off",
             queued);
    if (queued == 0)
      dtq_tb_log::error("cancel_tb_queued: no cancel was taken before its traceback hand-off");
  endtask

  // A set whose kappa is the largest U8.24 value at every qP, so lambda
  // saturates at 2^48 - 1 for every job above the lowest QPs
  task automatic test_lambda_saturation();
    dtq_tb_tables t = make_set(2, 10);
    int           result;
    for (int i = 0; i < 76; i++) begin
      t.words[12+2*i] = 32'h0001_0000;
      t.words[13+2*i] = 32'hFFFF_FFFF;
    end
    t.path = "";
    if (!t.parse()) dtq_tb_log::error("lambda_saturation: patched table image does not parse");
    env.reset(8);
    wait_cycles(4);
    env.load(t, 2, result);
    if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 2 gave result %0d", result));
    env.set_ready(ReadyNinety);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodRdoq, 0, 1, 31, 1, 2));
    for (int i = 0; i < 24; i++)
      void'(issue(
          ProfileRandom,
          2 + i % 4,
          2 + (i / 4) % 4,
          i % 3,
          20 + (43 * i) / 23,
          1 + i % 3,
          0,
          i % 2,
          31,
          0,
          2
      ));
    env.wait_idle(400000);
  endtask

  // ---------------------------------------------------------------------------
  // Cancels of jobs whose metric record is ready
  // ---------------------------------------------------------------------------
  // A job is committed by its first TVALID on any stream. A job whose own
  // metric beat is offered, or whose tiles have been offered while its record
  // waits behind an older metric beat, has a cancel dropped, and its beats
  // leave unchanged. A job whose record waits behind an older job's held
  // metric beat, with its tiles behind that job's held tiles, has offered
  // nothing, so its cancel is honoured and its one beat leaves cancelled.
  // A record counts as ready MetricSettle cycles after the shortest
  // traceback of its block.
  localparam int MetricSettle = 200;
  localparam int MetricRounds = 4;

  task automatic wait_metric_offered(dtq_tb_job job, int limit);
    longint deadline = now() + limit;
    while (!(tb_if.met_tvalid === 1'b1 && tb_if.met_tid == job.desc.tag) && now() < deadline)
      @(negedge clk);
  endtask

  task automatic wait_metric_taken(dtq_tb_job job, int limit);
    longint deadline = now() + limit;
    while (!job.met_done && now() < deadline) @(negedge clk);
    if (!job.met_done)
      dtq_tb_log::error(
          $sformatf(
          "cancel_metric_waiting: metric beat of %s not taken in %0d cycles", job.name(), limit));
  endtask

  task automatic wait_levels_taken(dtq_tb_job job, int limit);
    longint deadline = now() + limit;
    while (job.last_lvl_cycle < 0 && now() < deadline) @(negedge clk);
    if (job.last_lvl_cycle < 0)
      dtq_tb_log::error(
          $sformatf(
          "cancel_metric_waiting: level beats of %s not taken in %0d cycles", job.name(), limit));
  endtask

  task automatic wait_record_ready(dtq_tb_job job, int limit);
    longint deadline = now() + limit;
    while (job.tb_push_cycle < 0 && now() < deadline) @(negedge clk);
    while (now() < job.tb_push_cycle + job.count / 8 + MetricSettle && now() < deadline)
      @(negedge clk);
    if (job.tb_push_cycle < 0)
      dtq_tb_log::error(
          $sformatf(
          "cancel_metric_waiting: %s not handed to the traceback in %0d cycles", job.name(), limit
          ));
  endtask

  task automatic send_cancel(dtq_tb_job job);
    longint deadline = now() + 100;
    env.issuer.cancel(job.desc.tag, job, 0, 0);
    while (!job.cancel_sent && now() < deadline) @(negedge clk);
  endtask

  task automatic expect_cancel_counts(int done, int dropped, string what);
    expect_reg(RegCntCancelDone, 32'hFFFF_FFFF, 32'(done), {what, ": CNT_CANCEL_DONE"});
    expect_reg(RegCntCancelDrop, 32'hFFFF_FFFF, 32'(dropped), {what, ": CNT_CANCEL_DROP"});
    env.apb.write(RegCntCancelDone, 0);
    env.apb.write(RegCntCancelDrop, 0);
  endtask

  task automatic test_cancel_metric_waiting();
    int          sizes           [MetricRounds][2] = '{'{3, 3}, '{2, 2}, '{4, 4}, '{3, 2}};
    dtq_metric_t metric;
    string       what;
    int          offered = 0;
    int          behind = 0;
    int          after_tiles = 0;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.write(RegCntCancelDone, 0);
    env.apb.write(RegCntCancelDrop, 0);

    for (int round = 0; round < MetricRounds; round++) begin
      dtq_tb_job head;
      dtq_tb_job job;
      dtq_tb_job queued                  [3];
      int        log2w = sizes[round][0];
      int        log2h = sizes[round][1];

      // Own metric beat offered: the tile streams hold the head job's tiles,
      // so the job's first TVALID is its metric beat
      what = $sformatf("cancel_metric_waiting round %0d, metric beat offered", round);
      env.sinks[0].ready.mode = ReadyStall;
      env.sinks[1].ready.mode = ReadyStall;
      env.sinks[2].ready.mode = ReadyAlways;
      head = issue(ProfileDense, 2, 2, 0, 30, MethodRdoq);
      wait_metric_taken(head, 4000);
      env.sinks[2].ready.mode = ReadyStall;
      job = issue(ProfileDense, log2w, log2h, round % 3, 27 + round, MethodCycle[round], 0,
                  1'(round % 2));
      wait_metric_offered(job, 8000);
      wait_cycles(1 + 7 * round);
      if (!(tb_if.met_tvalid === 1'b1 && tb_if.met_tid == job.desc.tag) ||
          (tb_if.lvl_tvalid === 1'b1 && tb_if.lvl_tid == job.desc.tag) ||
          (tb_if.rec_tvalid === 1'b1 && tb_if.rec_tid == job.desc.tag))
        dtq_tb_log::error($sformatf(
                          "%s: the metric beat of %s was not alone at the ports before the cancel",
                          what,
                          job.name()
                          ));
      send_cancel(job);
      $display("NOTE: %s: %s offered its metric beat at cycle %0d, cancel taken at cycle %0d",
               what, job.name(), job.first_valid_cycle, job.cancel_cycle);
      wait_cycles(20);
      if (!(tb_if.met_tvalid === 1'b1 && tb_if.met_tid == job.desc.tag))
        dtq_tb_log::error($sformatf(
                          "%s: the offered metric beat of %s was withdrawn", what, job.name()));
      env.set_ready(ReadyAlways);
      env.wait_idle(40000);
      metric = dtq_tb_scoreboard::unpack_metric(job.got_metric);
      if (!job.met_done || metric.status != StatusOk || job.lvl_beats != job.tiles)
        dtq_tb_log::error($sformatf(
                          "%s: %s ended with status %0d and %0d of %0d level beats",
                          what,
                          job.name(),
                          metric.status,
                          job.lvl_beats,
                          job.tiles
                          ));
      else offered++;
      expect_cancel_counts(0, 1, what);

      // Tiles offered and taken while the record waits behind the head
      // job's held metric beat
      what = $sformatf("cancel_metric_waiting round %0d, tiles sent first", round);
      env.sinks[0].ready.mode = ReadyAlways;
      env.sinks[1].ready.mode = ReadyAlways;
      env.sinks[2].ready.mode = ReadyStall;
      head = issue(ProfileDense, 2, 2, 0, 31, MethodRdoq);
      job = issue(ProfileDense, log2w, log2h, 0, 29 + round, MethodCycle[(round+1)%4], 0,
                  1'(round % 2));
      wait_levels_taken(job, 8000);
      wait_record_ready(job, 8000);
      if (job.first_lvl_cycle < 0 || job.met_done)
        dtq_tb_log::error($sformatf(
                          "%s: %s had no level beat taken, or its metric beat left, before the cancel",
                          what,
                          job.name()
                          ));
      send_cancel(job);
      $display(
          "NOTE: %s: %s offered its first tile at cycle %0d, traceback hand-off at cycle %0d, cancel taken at cycle %0d",
          what, job.name(), job.first_valid_cycle, job.tb_push_cycle, job.cancel_cycle);
      wait_cycles(20);
      env.set_ready(ReadyAlways);
      env.wait_idle(40000);
      metric = dtq_tb_scoreboard::unpack_metric(job.got_metric);
      if (!job.met_done || metric.status != StatusOk)
        dtq_tb_log::error($sformatf("%s: %s ended with status %0d", what, job.name(), metric.status
                          ));
      else after_tiles++;
      expect_cancel_counts(0, 1, what);

      // Records queued behind the head job's held metric beat, tiles held too.
      // The first and last are cancelled and the middle one is left to run.
      what = $sformatf("cancel_metric_waiting round %0d, record queued", round);
      env.set_ready(ReadyStall);
      head = issue(ProfileDense, 2, 2, 0, 32, MethodRdoq);
      foreach (queued[q])
      queued[q] = issue(
          ProfileDense,
          q == 1 ? 3 : log2w,
          q == 1 ? 3 : log2h,
          (round + q) % 3,
          26 + 2 * q + round,
          MethodCycle[(round+q)%4],
          1'(q == 2 && round[0]),
          1'(q % 2)
      );
      foreach (queued[q]) wait_record_ready(queued[q], 12000);
      foreach (queued[q])
      if (queued[q].first_valid_cycle >= 0)
        dtq_tb_log::error(
            $sformatf("%s: %s offered a beat while the head job was held", what, queued[q].name()));
      send_cancel(queued[0]);
      send_cancel(queued[2]);
      foreach (queued[q])
      if (q != 1)
        $display(
            "NOTE: %s: %s handed to the traceback at cycle %0d, nothing offered, cancel taken at cycle %0d",
            what,
            queued[q].name(),
            queued[q].tb_push_cycle,
            queued[q].cancel_cycle
        );
      wait_cycles(20);
      env.set_ready(ReadyAlways);
      env.wait_idle(40000);
      foreach (queued[q]) begin
        metric = dtq_tb_scoreboard::unpack_metric(queued[q].got_metric);
        if (!queued[q].met_done || metric.status != (q == 1 ? StatusOk : StatusCancelled))
          dtq_tb_log::error($sformatf(
                            "%s: %s ended with status %0d", what, queued[q].name(), metric.status));
        else if (q != 1) behind++;
      end
      expect_cancel_counts(2, 0, what);
    end

    $display(
        "NOTE: cancel_metric_waiting: %0d cancels against an offered metric beat dropped, %0d against a job whose tiles had left dropped, %0d against a record queued behind a held beat honoured",
        offered, after_tiles, behind);
  endtask

  // ---------------------------------------------------------------------------
  // Block report around the dispatch of a waiting job
  // ---------------------------------------------------------------------------
  // Six 32x32 and six 32x16 DQ jobs run in the twelve slots with a 16x16 DQ
  // job queued behind each, so no slot has a free entry, and the coefficient
  // buffer keeps pages for the small jobs. Each small job that follows is
  // matched on its first beats and waits for a slot while its last beat is
  // held. The last beat is released at a swept distance before the predicted
  // dispatch, so that the block report, ReportLatency cycles after that beat,
  // comes before the choice, in it, in the transfer cycle or after. The
  // dispatch is predicted from the least positions left in any slot, and the
  // prediction is corrected by the dispatch of the small job before. The
  // probes see a dispatch in the cycle after its transfer, when the entry
  // turns busy, so the report falls in the transfer cycle when the last beat
  // comes ReportLatency + 1 cycles before the dispatch is seen.
  localparam int OfferWaves = 4;
  localparam int OfferProbes = 9;
  localparam int OfferNear = 40;
  localparam int OfferTargets[6] = '{3, 4, 5, 6, 7, 8};

  function automatic bit every_slot_full();
    /*verilator no_inline_task*/
    for (int l = 0; l < NumLanes; l++)
    for (int s = 0; s < NumSlots; s++) if (tb_if.lane_busy[l][s] !== 2'b11) return 0;
    return 1;
  endfunction

  function automatic int least_left();
    /*verilator no_inline_task*/
    int least = 1 << StageW;
    for (int l = 0; l < NumLanes; l++)
    for (int s = 0; s < NumSlots; s++)
    if (tb_if.lane_busy[l][s] === 2'b11 && int'(tb_if.lane_left[l][s]) < least)
      least = int'(tb_if.lane_left[l][s]);
    return least;
  endfunction

  // One small job: wait for the dispatch of the job before it and for its
  // own first beats, then hold its last beat until the target distance
  // before the predicted dispatch, or until its dispatch when no correction
  // is known yet. The dispatch cycle is -1 when none was seen.
  task automatic offer_probe(dtq_tb_job job, int index, int target, ref longint correction,
                             ref bit corrected, output bit waited, output longint dispatched);
    longint deadline = now() + 20000;
    longint predicted = -1;
    waited     = 0;
    dispatched = -1;
    while (env.probe.dispatch_log.size() < index && now() < deadline) @(negedge clk);
    while (job.first_coef_cycle < 0 && now() < deadline) @(negedge clk);
    wait_cycles(job.tiles + 2);
    if (every_slot_full() && env.probe.dispatch_log.size() <= index) begin
      waited = 1;
      while (now() < deadline && env.probe.dispatch_log.size() <= index) begin
        int least = least_left();
        if (predicted < 0 && least <= OfferNear) predicted = now() + 2 * least;
        if (corrected && predicted >= 0 && now() >= predicted + correction - target) break;
        @(negedge clk);
      end
    end
    job.pause_hold = 0;
    while ((env.probe.dispatch_log.size() <= index || job.last_coef_cycle < 0) && now() < deadline)
      @(negedge clk);
    if (env.probe.dispatch_log.size() <= index || job.last_coef_cycle < 0) begin
      dtq_tb_log::error(
          $sformatf("dispatch_report_offer: %s not dispatched or its block not sent", job.name()));
      return;
    end
    dispatched = env.probe.dispatch_log[index];
    if (waited && predicted >= 0) begin
      correction = dispatched - predicted;
      corrected  = 1;
    end
  endtask

  task automatic test_dispatch_report_offer();
    int     sizes            [4] [2] = '{'{3, 3}, '{3, 2}, '{2, 3}, '{4, 2}};
    int     distance         [$];
    int     waited_count = 0;
    int     near_report = 0;
    longint correction = 0;
    bit     corrected = 0;
    string  text = "";
    bring_up();
    env.set_ready(ReadyAlways);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);

    for (int wave = 0; wave < OfferWaves; wave++) begin
      dtq_tb_job larges                                [$];
      dtq_tb_job probes                                [$];
      int        first = env.probe.dispatch_log.size();

      // 32x32 and 32x16 blocks in the slots, 16x16 blocks queued behind them
      for (int i = 0; i < NumLaneSlots; i++)
      larges.push_back(issue(ProfileDense, 5, i % 2 ? 4 : 5, 0, 26 + i, MethodDq, 0, 1'(i % 2)));
      for (int i = 0; i < NumLaneSlots; i++)
      larges.push_back(issue(ProfileDense, 4, 4, 0, 28 + i % 8, MethodDq, 0, 1'(i % 2)));
      for (int k = 0; k < OfferProbes; k++) begin
        int n = OfferProbes * wave + k;
        dtq_tb_job job = new_job(
            ProfileDense,
            sizes[n%4][0],
            sizes[n%4][1],
            (n % 5 == 4) ? 1 : 0,
            27 + n % 9,
            MethodCycle[n%4],
            0,
            1'(n % 2)
        );
        job.pause_beat = job.tiles - 1;
        job.pause_hold = 1;
        env.issuer.push(job);
        probes.push_back(job);
      end

      foreach (probes[k]) begin
        int     target = OfferTargets[(OfferProbes*wave+k)%6];
        bit     waited;
        longint dispatched;
        offer_probe(probes[k], first + larges.size() + k, target, correction, corrected, waited,
                    dispatched);
        if (dispatched < 0) continue;
        $display(
            "NOTE: dispatch_report_offer wave %0d: %s %s, last input beat at %0d, dispatch seen at %0d, %0d cycles apart (aimed at %0d)",
            wave, probes[k].name(), waited ? "waited with every slot full" : "found a free slot",
            probes[k].last_coef_cycle, dispatched, dispatched - probes[k].last_coef_cycle, target);
        if (!waited) continue;
        waited_count++;
        distance.push_back(int'(dispatched - probes[k].last_coef_cycle));
      end
      env.wait_idle(200000);
      foreach (probes[k])
      if (probes[k].lane < 0)
        dtq_tb_log::error($sformatf(
                          "dispatch_report_offer: %s never seen in a loop", probes[k].name()));
    end

    // Report one cycle after the transfer, in it, and in the choice cycle
    for (int d = ReportLatency; d <= ReportLatency + 2; d++) begin
      int hits = 0;
      foreach (distance[i]) if (distance[i] == d) hits++;
      text = {text, $sformatf(" %0d cycles: %0d jobs;", d, hits)};
      if (hits == 0)
        dtq_tb_log::error($sformatf(
                          "dispatch_report_offer: no waiting job had its last input beat %0d cycles before its dispatch was seen",
                          d
                          ));
      if (d == ReportLatency + 1) near_report = hits;
    end
    $display(
        "NOTE: dispatch_report_offer: %0d small jobs waited with every slot full; last input beat to dispatch seen,%s %0d with the report in the transfer cycle",
        waited_count, text, near_report);
    if (waited_count < OfferProbes)
      dtq_tb_log::error(
          $sformatf(
          "dispatch_report_offer: only %0d small jobs waited with every slot full", waited_count));
  endtask

  // ===========================================================================
  // Long random run
  // ===========================================================================
  // Every block size in both transform forms and both component kinds, then
  // random jobs, in random order and every method. The output streams take
  // beats at a ready rate redrawn in every phase, and the coefficient and
  // descriptor ports have random gaps. Some jobs are cancelled at a delay
  // after their admission, drawn to fall before the block, in the loop or
  // near the outputs, and some at their first TVALID. Tags that no job holds
  // are cancelled too. Everything is drawn before the traffic starts, so a
  // seed gives the same stimulus whatever the timing of the design.
  localparam int SoakJobs = 400;
  localparam int SoakPhases = 64;
  localparam int SoakCancelPercent = 10;
  localparam int SoakStrangers = 4;
  localparam int SoakStrangerGap = 3000;
  localparam int NumTags = 1 << TagW;

  typedef struct packed {
    int log2w;
    int log2h;
    int comp;
    int ts;
  } dtq_tb_shape_t;

  typedef struct {
    dtq_tb_job job;
    int        delay;
    bit        on_valid;
    bit        admitted;
    bit        sent;
  } dtq_tb_soak_cancel_t;

  function automatic dtq_tb_profile_e soak_profile();
    /*verilator no_inline_task*/
    int pick = $urandom_range(99);
    if (pick < 35) return ProfileDense;
    if (pick < 70) return ProfileRandom;
    if (pick < 82) return ProfileSparse;
    if (pick < 92) return ProfileLarge;
    return ProfileSubThreshold;
  endfunction

  function automatic int soak_qp();
    /*verilator no_inline_task*/
    if ($urandom_range(99) < 8) return int'($urandom_range(63 + 12)) - 12;
    return int'($urandom_range(42, 22));
  endfunction

  task automatic test_soak_random();
    dtq_tb_shape_t shapes[$];
    dtq_tb_job jobs[$];
    dtq_tb_soak_cancel_t cancels[$];
    int strangers = 0;
    int percents[SoakPhases];
    int phase_cycles[SoakPhases];
    int phase = 0;
    longint phase_end;
    longint started;
    longint deadline;
    longint coefficients = 0;
    int methods[2][4] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
    int sent = 0;
    int on_valid = 0;
    logic [31:0] done_count;
    logic [31:0] drop_count;
    int joint_modes[4] = '{0, 0, 0, 0};
    bring_up(1, ImageB10Joint);
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.write(RegCntCancelDone, 0);
    env.apb.write(RegCntCancelDrop, 0);

    // Shapes: log2w, log2h, component, transform skip
    for (int ts = 0; ts < 2; ts++)
      for (int chroma = 0; chroma < 2; chroma++)
        for (int w = 2; w <= 6; w++)
          for (int h = 2; h <= 6; h++)
            if ((w <= 5 && h <= 5) || (!ts && !chroma))
              shapes.push_back('{w, h, chroma ? 1 + (w + h) % 2 : 0, ts});
    while (shapes.size() < SoakJobs) begin
      int comp = ($urandom_range(99) < 60) ? 0 : int'($urandom_range(2, 1));
      int ts = $urandom_range(99) < 15;
      int limit = (comp != 0 || ts) ? 5 : 6;
      shapes.push_back('{int'($urandom_range(limit, 2)), int'($urandom_range(limit, 2)), comp, ts});
    end
    shapes.shuffle();

    // Jobs, cancels and phases, all drawn ahead of the traffic
    foreach (shapes[i]) begin
      int method = $urandom_range(3);
      dtq_tb_profile_e profile = soak_profile();
      int qp = soak_qp();
      bit intra = 1'($urandom_range(1));
      int joint = (shapes[i].comp != 0 && $urandom_range(
          99
      ) < JointPercent) ? random_joint_mode(
          intra
      ) : JointNone;
      dtq_tb_job job = new_job(
          profile,
          shapes[i].log2w,
          shapes[i].log2h,
          (joint == JointNone) ? shapes[i].comp : (joint == JointMode3) ? 2 : 1,
          qp,
          method,
          1'(shapes[i].ts),
          intra,
          31,
          0,
          1,
          -1,
          joint,
          1'($urandom_range(
              1))
      );
      joint_modes[joint]++;
      jobs.push_back(job);
      methods[shapes[i].ts][method]++;
      if ($urandom_range(99) < SoakCancelPercent) begin
        dtq_tb_soak_cancel_t c;
        int                  kind = $urandom_range(3);
        c.job = job;
        c.on_valid = kind == 3;
        c.delay = kind == 0 ? $urandom_range(40) : kind == 1 ? $urandom_range(600, 41) :
            kind == 2 ? $urandom_range(4000, 601) : $urandom_range(1);
        c.admitted = 0;
        c.sent = 0;
        cancels.push_back(c);
      end
    end
    foreach (percents[p]) begin
      percents[p]     = $urandom_range(95, 30);
      phase_cycles[p] = $urandom_range(8000, 1000);
    end
    foreach (methods[t, m])
      if (methods[t][m] == 0)
        dtq_tb_log::error($sformatf(
                          "soak_random: no job of method %0d with transform skip %0d", m, t));

    // Traffic
    env.src.gap_percent    = 20;
    env.issuer.gap_percent = 10;
    env.set_ready(ReadyRandom, percents[0]);
    phase_end = now() + phase_cycles[0];
    started   = now();
    deadline  = now() + 900000;
    foreach (jobs[i]) env.issuer.push(jobs[i]);
    while ((env.sb.outstanding() > 0 || env.issuer.pending > 0 || env.src.busy ||
            env.issuer.cancel_tag.size() > 0) && now() < deadline) begin
      @(negedge clk);
      #1;
      if (now() >= phase_end) begin
        phase = (phase + 1) % SoakPhases;
        env.set_ready(ReadyRandom, percents[phase]);
        phase_end = now() + phase_cycles[phase];
      end

      // A job counts as admitted from the first cycle after its transfer in
      // which the descriptor port is ready, and a cancel waits for that
      foreach (cancels[i]) begin
        dtq_tb_job job = cancels[i].job;
        if (cancels[i].sent || job.accept_cycle < 0) continue;
        if (!cancels[i].admitted && now() > job.accept_cycle && tb_if.desc_ready === 1'b1)
          cancels[i].admitted = 1;
        if (!cancels[i].admitted || now() < job.accept_cycle + 2 + cancels[i].delay) continue;
        if (job.completed) continue;
        env.issuer.cancel(job.desc.tag, job, cancels[i].on_valid, 0);
        cancels[i].sent = 1;
        sent++;
        if (cancels[i].on_valid) on_valid++;
      end

      // An unused tag lies half the tag space past the oldest incomplete job,
      // far beyond the jobs in flight and those about to be admitted
      if (strangers < SoakStrangers && now() >= started + SoakStrangerGap * (strangers + 1))
        foreach (jobs[i])
        if (!jobs[i].completed) begin
          env.issuer.cancel(TagW'(int'(jobs[i].desc.tag) + NumTags / 2), null, 0, 0);
          strangers++;
          sent++;
          break;
        end
    end
    if (now() >= deadline)
      dtq_tb_log::error($sformatf(
                        "soak_random: %0d jobs outstanding after %0d cycles",
                        env.sb.outstanding(),
                        deadline - started
                        ));
    wait_cycles(50);
    env.set_ready(ReadyAlways);

    // Every cancel is counted once, honoured or dropped
    foreach (jobs[i]) coefficients += jobs[i].count;
    env.apb.read(RegCntCancelDone, done_count);
    env.apb.read(RegCntCancelDrop, drop_count);
    if (done_count != 32'(env.sb.cancels_honoured) || done_count + drop_count != 32'(sent))
      dtq_tb_log::error($sformatf(
                        "soak_random: %0d cancels sent, %0d honoured by the scoreboard, CNT_CANCEL_DONE %0d, CNT_CANCEL_DROP %0d",
                        sent,
                        env.sb.cancels_honoured,
                        done_count,
                        drop_count
                        ));
    $display(
        "NOTE: soak_random: %0d jobs, %0d coefficients, %0d cycles; cancels sent %0d (%0d at a first TVALID, %0d of unused tags), honoured %0d, dropped %0d; %0d ready phases",
        jobs.size(), coefficients, now() - started, sent, on_valid, strangers, done_count,
        drop_count, phase + 1);
    $display("NOTE: soak_random: joint jobs of mode 1 %0d, mode 2 %0d, mode 3 %0d", joint_modes[1],
             joint_modes[2], joint_modes[3]);
  endtask

  // ===========================================================================
  // Cancel sweep over a traceback
  // ===========================================================================
  // Each round hands a dense 32x32 to the traceback of its lane and cancels it
  // at one offset from the hand-off. Pilots issued from idle just ahead of it
  // steer it to one lane slot by the dispatch rule. For slot 0 of lane L, an
  // 8x8 in slot 0 of each lane below L leaves slot 0 of L the first idle slot
  // with the most ring space. For slot 1 of lane L, every lane takes a pilot
  // in slot 0, a 16x8 but an 8x8 in L, so the idle slot 1 of L has the most
  // ring space. Fillers issued near the end of its loop take the ten slots of
  // the other lanes, so the dense partner after them goes to the other slot of
  // the victim's lane and starts close to the hand-off, and the jobs behind it
  // fill the victim's own slot and the fillers' second entries. The outputs
  // run freely, so the victim's first TVALID comes early in its traceback and
  // the later offsets lose.
  //
  // The offsets of a pass go to the twelve lane slots in turn, shifted by
  // SweepShift from one pass to the next, so each lane slot meets both early
  // and late offsets. Closing rounds add, for each transform form, cancels in
  // the cycle of the first TVALID, sent by the issuer on that TVALID, and
  // cancels one cycle before it. The latter are timed with the distance from
  // the hand-off to the first TVALID that the lost cancels of that form
  // measured, and count only if every such distance of the form was the same.
  //
  // A cancel queued on a falling edge is driven from the next one, so each
  // wait ends one cycle before the target cycle of the transfer. The hand-off
  // is seen one cycle late, so offsets below 2 are timed from the last
  // position with the shortest hand-off latency of the earlier rounds.
  localparam int SweepFirst = -8;
  localparam int SweepLast = 40;
  localparam int SweepPasses = 2;
  localparam int SweepShift = 7;
  localparam int SweepClosing = 2;
  localparam int SweepCaseLeast = 2;
  localparam int SweepLead = 120;
  localparam int SweepFillers = 2 * NumLanes - 2;
  localparam int SweepWindow = 64;
  localparam int SweepGap = 16;
  localparam int SweepPlaces = NumLanes * NumSlots;

  typedef enum int {
    SweepTimed,
    SweepOnValid,
    SweepBeforeValid
  } dtq_tb_sweep_e;

  // A form of -1 leaves the transform form to the round number
  typedef struct {
    dtq_tb_sweep_e mode;
    int            offset;
    int            place;
    int            form;
  } dtq_tb_sweep_round_t;

  task automatic cancel_before_handoff(dtq_tb_job job, longint delay);
    longint deadline = now() + StageWait;
    while (job.last_pos_cycle < 0 && now() < deadline) @(negedge clk);
    if (job.last_pos_cycle < 0)
      $display("NOTE: %s passed no last position by the deadline, cancelled anyway", job.name());
    else while (now() < job.last_pos_cycle + delay) @(negedge clk);
    env.issuer.cancel(job.desc.tag, job, 0, 0);
  endtask

  // Largest gap between the last position of a block and the first position
  // of the next block of its slot, over the blocks accepted from a cycle on
  function automatic longint slot_follow_gap(longint from, output string where, output int lanes);
    /*verilator no_inline_task*/
    longint worst = -1;
    bit     paired     [NumLanes];
    where = "no pair";
    lanes = 0;
    for (int l = 0; l < NumLanes; l++)
    for (int s = 0; s < NumSlots; s++)
    for (int i = 1; i < env.probe.started[l][s].size(); i++) begin
      dtq_tb_job earlier = env.probe.started[l][s][i-1];
      dtq_tb_job later = env.probe.started[l][s][i];
      longint    gap;
      if (earlier.accept_cycle < from || earlier.last_pos_cycle < 0) continue;
      gap = env.probe.first_position(later) - earlier.last_pos_cycle;
      if (!paired[l]) lanes++;
      paired[l] = 1;
      if (gap > worst) begin
        worst = gap;
        where = $sformatf("%s after %s in %s", later.name(), earlier.name(), slot_name(l, s));
      end
    end
    return worst;
  endfunction

  function automatic string sweep_place(dtq_tb_job job, longint handoff);
    /*verilator no_inline_task*/
    if (job.lane < 0) return $sformatf("%s in no slot", job.name());
    return $sformatf(
        "%s in %s from %0d (%0d from the hand-off)",
        job.name(),
        slot_name(
            job.lane, job.slot
        ),
        env.probe.first_position(
            job
        ),
        env.probe.first_position(
            job
        ) - handoff
    );
  endfunction

  // Pilots that steer the next job to one lane slot from idle. They hold
  // their ring space until they retire, long after that job is chosen.
  function automatic void issue_pilots(int lane, int slot, int kind);
    /*verilator no_inline_task*/
    for (int l = 0; l < NumLanes; l++)
    if (slot == 1 || l < lane)
      void'(issue(
          ProfileDense, (slot == 1 && l != lane) ? 4 : 3, 3, 0, 30, MethodCycle[(l+kind)%4]
      ));
  endfunction

  function automatic dtq_tb_sweep_round_t sweep_round(dtq_tb_sweep_e mode, int offset, int place,
                                                      int form);
    /*verilator no_inline_task*/
    dtq_tb_sweep_round_t r;
    r.mode   = mode;
    r.offset = offset;
    r.place  = place % SweepPlaces;
    r.form   = form;
    return r;
  endfunction

  task automatic test_cancel_traceback_sweep();
    dtq_tb_sweep_round_t plan              [       $];
    int                  honoured = 0;
    int                  dropped = 0;
    int                  beside = 0;
    int                  behind_count = 0;
    int                  least = SweepLast;
    int                  most = SweepFirst;
    longint              latency = -1;
    int                  place_rounds      [NumLanes]             [NumSlots];
    int                  place_honoured    [NumLanes]             [NumSlots];
    int                  place_dropped     [NumLanes]             [NumSlots];
    int                  same_cycle        [       2] = '{0, 0};
    int                  one_early         [       2] = '{0, 0};
    longint              reach_least       [       2] = '{-1, -1};
    longint              reach_most        [       2] = '{-1, -1};
    bit                  round_form        [       $];
    bit                  round_honoured    [       $];
    longint              round_actual      [       $];
    dtq_tb_job           wave              [       $];
    longint              wave_start;
    string               where;
    longint              gap;
    int                  lanes;
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDq, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.write(RegCntCancelDone, 0);
    env.apb.write(RegCntCancelDrop, 0);
    foreach (place_rounds[l, s]) begin
      place_rounds[l][s]   = 0;
      place_honoured[l][s] = 0;
      place_dropped[l][s]  = 0;
    end

    // Offsets timed on the hand-off first, so the latency is known for the
    // rest, then the closing rounds of each form
    for (int pass = 0; pass < SweepPasses; pass++) begin
      for (int d = 2; d <= SweepLast; d++)
      plan.push_back(sweep_round(SweepTimed, d, d - SweepFirst + SweepShift * pass, -1));
      for (int d = SweepFirst; d < 2; d++)
      plan.push_back(sweep_round(SweepTimed, d, d - SweepFirst + SweepShift * pass, -1));
    end
    for (int form = 0; form < 2; form++)
      for (int i = 0; i < SweepClosing; i++) begin
        plan.push_back(sweep_round(SweepOnValid, 0, SweepShift * plan.size(), form));
        plan.push_back(sweep_round(SweepBeforeValid, 0, SweepShift * plan.size(), form));
      end

    foreach (plan[round]) begin
      int          offset = plan[round].offset;
      int          lane = plan[round].place % NumLanes;
      int          slot = plan[round].place / NumLanes;
      int          pass = round / (SweepLast - SweepFirst + 1);
      int          kind = round + 2 * pass;
      bit          ts = (plan[round].form < 0) ? kind % 6 == 5 : 1'(plan[round].form);
      dtq_tb_job   victim;
      dtq_tb_job   partner;
      dtq_tb_job   behind                                                             [$];
      dtq_metric_t metric;
      bit          expect_honoured;
      bit          partner_running;
      bit          behind_running = 0;
      longint      handoff;
      longint      actual;
      string       timing;
      env.set_ready(round % 3 == 2 ? ReadyNinety : ReadyAlways);
      issue_pilots(lane, slot, kind);
      victim = issue(
          ProfileDense,
          5,
          5,
          (kind % 5 == 3) ? 1 + pass % 2 : 0,
          26 + kind % 12,
          MethodCycle[kind%4],
          ts,
          1'(kind % 2)
      );
      ts = victim.desc.ts;
      wait_positions(victim, victim.count - SweepLead, 8000);

      // Fillers, the partner, then the jobs behind
      for (int i = 0; i < SweepFillers; i++)
      void'(issue(
          ProfileDense, 4, 4, (i % 4 == 3) ? 2 : 0, 24 + i, MethodCycle[(i+kind)%4], 0, 1'(i % 2)
      ));
      partner = issue(
          ProfileDense,
          5,
          (kind % 4 == 1) ? 4 : 5,
          0,
          30 + kind % 8,
          MethodCycle[(kind+1)%4],
          0,
          1'(kind % 2)
      );
      behind.push_back(
          issue(ProfileDense, 5, round[0] ? 5 : 4, 0, 28 + kind % 5, MethodCycle[(kind+2)%4]));
      behind.push_back(issue(ProfileDense, 4, 4, 0, 32, MethodCycle[(kind+3)%4], 1));
      behind.push_back(issue(ProfileRandom, 3, 3, 1, 34, MethodCycle[kind%4]));
      behind.push_back(issue(ProfileDense, 2, 3, 0, 30, MethodDq, 0, 0));

      // Cancel at the offset, on the first TVALID, or one cycle before it
      if (plan[round].mode == SweepBeforeValid) begin
        if (reach_least[ts] < 0)
          dtq_tb_log::error($sformatf(
                            "cancel_traceback_sweep round %0d: no first TVALID of a ts%0d victim measured yet",
                            round,
                            ts
                            ));
        else offset = int'(reach_least[ts]) - 1;
      end
      timing = $sformatf("offset %0d", offset);
      if (plan[round].mode == SweepBeforeValid)
        timing = $sformatf("offset %0d, one cycle before the first TVALID", offset);
      if (plan[round].mode == SweepOnValid) begin
        timing = "on the first TVALID";
        env.issuer.cancel(victim.desc.tag, victim, 1, 0);
      end else if (offset >= 2) cancel_in_traceback(victim, offset - 1);
      else if (latency < 0)
        dtq_tb_log::error(
            "cancel_traceback_sweep: no hand-off latency measured before the early offsets");
      else cancel_before_handoff(victim, latency + offset - 1);
      env.wait_idle(100000);
      wait_cycles(20);
      if (env.sb.outstanding() > 0) begin
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_sweep: round %0d left %0d jobs incomplete, sweep stopped",
                          round,
                          env.sb.outstanding()
                          ));
        break;
      end

      // Outcome by the commit rule, and the counters
      metric = dtq_tb_scoreboard::unpack_metric(victim.got_metric);
      expect_honoured = victim.cancel_sent &&
          (victim.first_valid_cycle < 0 || victim.cancel_cycle < victim.first_valid_cycle);
      if (!victim.cancel_sent || !victim.met_done)
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_sweep: cancel of %s sent %0d, metric beat %0d",
                          victim.name(),
                          victim.cancel_sent,
                          victim.met_done
                          ));
      else if (metric.status != (expect_honoured ? StatusCancelled : StatusOk))
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_sweep: %s cancelled at cycle %0d, first TVALID %0d, status %0d",
                          victim.name(),
                          victim.cancel_cycle,
                          victim.first_valid_cycle,
                          metric.status
                          ));
      if (expect_honoured) honoured++;
      else dropped++;
      if (victim.cancel_sent && victim.cancel_cycle == victim.first_valid_cycle) same_cycle[ts]++;
      expect_cancel_counts(expect_honoured, !expect_honoured, $sformatf(
                           "cancel_traceback_sweep round %0d", round));

      // Where the cancel met the victim, and the blocks beside and behind it.
      // A cancel before the hand-off stops it, so the hand-off is then the
      // last position plus the latency.
      if (offset >= 2 && victim.tb_push_cycle >= 0 && victim.last_pos_cycle >= 0 &&
          (latency < 0 || victim.tb_push_cycle - victim.last_pos_cycle < latency))
        latency = victim.tb_push_cycle - victim.last_pos_cycle;
      handoff = (victim.tb_push_cycle >= 0) ? victim.tb_push_cycle :
          victim.last_pos_cycle + latency;
      actual = victim.cancel_cycle - handoff;
      if (actual < least) least = int'(actual);
      if (actual > most) most = int'(actual);
      if (!expect_honoured && victim.tb_push_cycle >= 0 && victim.first_valid_cycle >= 0) begin
        longint reach = victim.first_valid_cycle - victim.tb_push_cycle;
        if (reach_least[ts] < 0 || reach < reach_least[ts]) reach_least[ts] = reach;
        if (reach > reach_most[ts]) reach_most[ts] = reach;
      end
      round_form.push_back(ts);
      round_honoured.push_back(expect_honoured);
      round_actual.push_back(actual);
      if (victim.lane >= 0) begin
        place_rounds[victim.lane][victim.slot]++;
        if (expect_honoured) place_honoured[victim.lane][victim.slot]++;
        else place_dropped[victim.lane][victim.slot]++;
      end
      if (victim.lane != lane || victim.slot != slot)
        $display(
            "NOTE: cancel_traceback_sweep round %0d: %s aimed at %s ran in %s",
            round,
            victim.name(),
            slot_name(
                lane, slot
            ),
            victim.lane >= 0 ? slot_name(
                victim.lane, victim.slot
            ) : "no slot"
        );
      partner_running = partner.lane == victim.lane && partner.slot == 1 - victim.slot &&
          partner.first_pos_cycle >= 0 &&
          env.probe.first_position(partner) <= victim.cancel_cycle &&
          (partner.last_pos_cycle < 0 || partner.last_pos_cycle > victim.cancel_cycle);
      if (partner_running) beside++;
      foreach (behind[i])
      if (behind[i].lane == victim.lane && behind[i].slot == victim.slot &&
            behind[i].first_pos_cycle >= 0 &&
            env.probe.first_position(
              behind[i]
          ) <= victim.cancel_cycle)
        behind_running = 1;
      if (behind_running) behind_count++;
      $display(
          "NOTE: cancel_traceback_sweep round %0d, %s: %s in %s, last position %0d, hand-off %0d, cancel %0d (%0d from the hand-off), first TVALID %0d, stage %s, %s; partner %s; behind %s%s",
          round, timing, victim.name(), victim.lane >= 0 ? slot_name(victim.lane, victim.slot
          ) : "no slot", victim.last_pos_cycle, victim.tb_push_cycle, victim.cancel_cycle, actual,
          victim.first_valid_cycle, cancel_stage(victim), expect_honoured ? "honoured" : "dropped",
          sweep_place(partner, handoff), sweep_place(behind[0], handoff),
          behind_running ? ", a job behind it in its slot at the cancel" : "");
      if (partner.lane != victim.lane || partner.slot != 1 - victim.slot ||
          partner.first_pos_cycle < 0 ||
          env.probe.first_position(
              partner
          ) < handoff - SweepWindow || env.probe.first_position(
              partner
          ) > handoff + SweepWindow)
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_sweep round %0d: partner %s did not start in the other slot of the victim's lane within %0d cycles of the hand-off",
                          round,
                          partner.name(),
                          SweepWindow
                          ));
      if (behind[0].lane != victim.lane || behind[0].slot != victim.slot ||
          behind[0].first_pos_cycle < 0 ||
          env.probe.first_position(
              behind[0]
          ) > handoff + SweepWindow)
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_sweep round %0d: %s did not start in the victim's slot within %0d cycles of the hand-off",
                          round,
                          behind[0].name(),
                          SweepWindow
                          ));
    end

    // Every survivor page back. The third dense 32x32 of each lane takes the
    // last four free pages while the first two hold theirs, so a page that a
    // cancel did not return delays its start behind the block before it.
    env.set_ready(ReadyAlways);
    wave_start = now();
    issue_long(3 * NumLanes, wave);
    env.wait_idle(100000);
    wait_cycles(50);
    gap = slot_follow_gap(wave_start, where, lanes);
    $display(
        "NOTE: cancel_traceback_sweep: closing wave, %0d lanes ran two 32x32 blocks in one slot, largest gap between them %0d cycles (%s)",
        lanes, gap, where);
    if (lanes != NumLanes)
      dtq_tb_log::error($sformatf(
                        "cancel_traceback_sweep: %0d lanes ran two 32x32 blocks of the closing wave in one slot, expected %0d",
                        lanes,
                        NumLanes
                        ));
    if (gap > SweepGap)
      dtq_tb_log::error($sformatf(
                        "cancel_traceback_sweep: %s started %0d cycles after the block before it, so it waited for survivor pages",
                        where,
                        gap
                        ));
    for (int l = 0; l < NumLanes; l++)
      for (int s = 0; s < NumSlots; s++)
        if (tb_if.lane_busy[l][s] !== 2'b00)
          dtq_tb_log::error($sformatf(
                            "cancel_traceback_sweep: %s holds entries %b after the last job",
                            slot_name(
                                l, s
                            ),
                            tb_if.lane_busy[l][s]
                            ));
    expect_cancel_counts(0, 0, "cancel_traceback_sweep closing wave");

    // Rounds and outcomes of each lane slot
    $display(
        "NOTE: cancel_traceback_sweep: %0d rounds, cancels %0d to %0d cycles from the hand-off, %0d honoured, %0d dropped; partner running in the other slot at %0d cancels, a job behind in the victim's slot at %0d; hand-off %0d cycles after the last position",
        plan.size(), least, most, honoured, dropped, beside, behind_count, latency);
    $display("NOTE: cancel_traceback_sweep: lane slot      rounds  honoured  dropped");
    foreach (place_rounds[l, s]) begin
      $display("NOTE: cancel_traceback_sweep: %s %8d %9d %8d", slot_name(l, s), place_rounds[l][s],
               place_honoured[l][s], place_dropped[l][s]);
      if (place_honoured[l][s] == 0 || place_dropped[l][s] == 0)
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_sweep: %s had %0d rounds, %0d honoured and %0d dropped, both outcomes expected",
                          slot_name(
                              l, s
                          ),
                          place_rounds[l][s],
                          place_honoured[l][s],
                          place_dropped[l][s]
                          ));
    end
    if (least > SweepFirst || most < SweepLast)
      dtq_tb_log::error($sformatf(
                        "cancel_traceback_sweep: cancels %0d to %0d cycles from the hand-off, expected %0d to %0d",
                        least,
                        most,
                        SweepFirst,
                        SweepLast
                        ));

    // Cancels at and one cycle before the first TVALID, by transform form
    foreach (round_actual[i])
      if (round_honoured[i] && reach_least[round_form[i]] >= 0 &&
          reach_least[round_form[i]] == reach_most[round_form[i]] &&
          round_actual[i] == reach_least[round_form[i]] - 1)
        one_early[round_form[i]]++;
    for (int form = 0; form < 2; form++) begin
      $display(
          "NOTE: cancel_traceback_sweep: ts%0d victims, first TVALID %0d to %0d cycles after the hand-off, %0d cancels in its cycle, %0d one cycle before it",
          form, reach_least[form], reach_most[form], same_cycle[form], one_early[form]);
      if (reach_least[form] < 0 || reach_least[form] != reach_most[form])
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_sweep: first TVALID of ts%0d victims %0d to %0d cycles after the hand-off, so no cancel is known to come one cycle before it",
                          form,
                          reach_least[form],
                          reach_most[form]
                          ));
      if (same_cycle[form] < SweepCaseLeast || one_early[form] < SweepCaseLeast)
        dtq_tb_log::error($sformatf(
                          "cancel_traceback_sweep: ts%0d victims had %0d cancels in the cycle of the first TVALID and %0d one cycle before it, expected %0d of each",
                          form,
                          same_cycle[form],
                          one_early[form],
                          SweepCaseLeast
                          ));
    end
  endtask

  // ===========================================================================
  // Job errors and their counters
  // ===========================================================================
  // JOB_ERROR must raise irq_o within IrqBound cycles of the job's metric beat.
  // Each sweep trial holds an 8x8 block after its first beat and then sends
  // its second beat with TLAST, so the block ends short. The descriptor or
  // cancel that meets it is queued a swept number of cycles before or after
  // the release, and the offset from the last beat is measured afterwards.
  localparam int IrqBound = 8;
  localparam int MeetFirst = -8;
  localparam int MeetLast = 14;
  localparam int MeetLeast = -4;
  localparam int MeetMost = 10;
  localparam int MeetSettle = 40;
  localparam int MeetTail = 40;
  localparam int CancelWinsLast = 4;
  localparam logic [ApbAddrW-1:0] MeetCounters[4] = '{
      RegCntJobsError,
      RegCntLenError,
      RegCntCancelDone,
      RegCntCancelDrop
  };

  // 8x8 SDH job whose block ends with TLAST on its second beat of four
  function automatic dtq_tb_job short_job(bit slice_start = 0, int tag = -1);
    /*verilator no_inline_task*/
    dtq_tb_job job = new_job(ProfileRandom, 3, 3, 0, 30, MethodSdh, 0, 1, 31, slice_start, 1, tag);
    job.coef_beats   = 2;
    job.force_status = StatusLenError;
    return job;
  endfunction

  // Cycle of the first irq_o seen high from now until the metric beat of a
  // job and IrqBound cycles after it, or -1
  task automatic watch_irq(dtq_tb_job job, output longint rise, input int limit);
    longint deadline = now() + limit;
    rise = -1;
    while (now() < deadline && !(job.met_done && (rise >= 0 || now() > job.met_cycle + IrqBound)))
    begin
      @(negedge clk);
      if (rise < 0 && tb_if.irq === 1'b1) rise = now();
    end
  endtask

  task automatic expect_irq(dtq_tb_job job, longint rise, longint earliest, string what);
    /*verilator no_inline_task*/
    if (!job.met_done)
      dtq_tb_log::error($sformatf("len_error_counts: no metric beat of %s", job.name()));
    else if (rise < 0)
      dtq_tb_log::error($sformatf(
                        "len_error_counts: irq_o low through %0d cycles after the metric beat of %s at cycle %0d",
                        IrqBound,
                        job.name(),
                        job.met_cycle
                        ));
    else if (rise <= earliest)
      dtq_tb_log::error(
          $sformatf(
          "len_error_counts: irq_o high at cycle %0d, before %s at cycle %0d", rise, what, earliest
          ));
    else
      $display(
          "NOTE: len_error_counts: irq_o high %0d cycles after the metric beat of %s",
          rise - job.met_cycle,
          job.name()
      );
  endtask

  // A short block with only JOB_ERROR enabled, then a descriptor error
  task automatic test_len_error_counts();
    dtq_tb_job          job;
    dtq_tb_job          bad;
    dtq_metric_t        metric;
    logic        [31:0] jobs_error;
    longint             rise;
    bring_up();
    expect_reg(RegStatus, 32'h0070_0000, 32'(LoadOk) << 20, "len_error_counts: LOAD_RESULT");
    env.apb.write(RegIrqStatus, 32'h1F);
    env.apb.write(RegIrqEnable, 32'h10);
    env.apb.read(RegCntJobsError, jobs_error);
    if (tb_if.irq !== 1'b0) dtq_tb_log::error("len_error_counts: irq_o high before any job");

    // Tag 52, slice start on the loaded set, TLAST on the second beat
    job = short_job(1, 52);
    env.issuer.push(job);
    watch_irq(job, rise, 20000);
    expect_irq(job, rise, job.last_coef_cycle, "the last beat of its block");
    metric = dtq_tb_scoreboard::unpack_metric(job.got_metric);
    if (metric.status != StatusLenError)
      dtq_tb_log::error($sformatf(
                        "len_error_counts: metric status %0d, expected %0d, %s",
                        metric.status,
                        StatusLenError,
                        job.name()
                        ));
    env.wait_idle(20000);
    expect_reg(RegCntLenError, 32'hFFFF_FFFF, 32'd1, "len_error_counts: CNT_LEN_ERROR");
    expect_reg(RegIrqRaw, 32'h10, 32'h10, "len_error_counts: IRQ_RAW after the length error");
    expect_reg(RegIrqStatus, 32'h1F, 32'h10, "len_error_counts: IRQ_STATUS after the length error");
    expect_reg(RegCntJobsError, 32'hFFFF_FFFF, jobs_error + 1,
               "len_error_counts: CNT_JOBS_ERROR after the length error");

    // A QP error for comparison, with JOB_ERROR cleared first
    env.apb.write(RegIrqStatus, 32'h10);
    expect_reg(RegIrqRaw, 32'h10, 32'h0, "len_error_counts: IRQ_RAW after the clear");
    if (tb_if.irq !== 1'b0) dtq_tb_log::error("len_error_counts: irq_o high after the clear");
    bad = issue(ProfileRandom, 3, 3, 0, -20, MethodSdh);
    watch_irq(bad, rise, 20000);
    expect_irq(bad, rise, bad.accept_cycle, "its descriptor transfer");
    metric = dtq_tb_scoreboard::unpack_metric(bad.got_metric);
    if (metric.status != StatusQpError)
      dtq_tb_log::error($sformatf(
                        "len_error_counts: metric status %0d, expected %0d, %s",
                        metric.status,
                        StatusQpError,
                        bad.name()
                        ));
    env.wait_idle(20000);
    expect_reg(RegIrqRaw, 32'h10, 32'h10, "len_error_counts: IRQ_RAW after the QP error");
    expect_reg(RegCntLenError, 32'hFFFF_FFFF, 32'd1,
               "len_error_counts: CNT_LEN_ERROR after the QP error");
    expect_reg(RegCntJobsError, 32'hFFFF_FFFF, jobs_error + 2,
               "len_error_counts: CNT_JOBS_ERROR after the QP error");
  endtask

  // Issue a short job and wait until its first beat has been taken
  task automatic start_short(dtq_tb_job job, string name);
    longint deadline = now() + 20000;
    job.pause_beat = 1;
    job.pause_hold = 1;
    env.issuer.push(job);
    while (job.first_coef_cycle < 0 && now() < deadline) @(negedge clk);
    if (job.first_coef_cycle < 0)
      dtq_tb_log::error($sformatf("%s: first beat of %s not taken", name, job.name()));
    wait_cycles(MeetSettle);
  endtask

  // Every offset from MeetLeast to MeetMost must have had a trial
  function automatic void expect_offsets(string name, ref int trials[int]);
    /*verilator no_inline_task*/
    for (int offset = MeetLeast; offset <= MeetMost; offset++)
    if (!trials.exists(offset))
      dtq_tb_log::error($sformatf("%s: no trial at %0d cycles from the last beat", name, offset));
  endfunction

  // A descriptor error admitted around the block report of a length error.
  // Both jobs take an error status, so CNT_JOBS_ERROR must rise by two.
  task automatic test_len_error_with_desc();
    logic  [31:0] count;
    logic  [31:0] previous;
    int           trials        [int];
    string        outcomes = "";
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    env.apb.read(RegCntJobsError, previous);
    for (int target = MeetFirst; target <= MeetLast; target++) begin
      dtq_tb_job victim = short_job();
      dtq_tb_job bad = new_job(ProfileRandom, 3, 3, 0, -20, MethodSdh);
      longint    offset;
      env.apb.write(RegIrqStatus, 32'h10);
      start_short(victim, "len_error_with_desc");
      if (target < 0) begin
        env.issuer.push(bad);
        wait_cycles(-target);
        victim.pause_hold = 0;
      end else begin
        victim.pause_hold = 0;
        wait_cycles(target);
        env.issuer.push(bad);
      end
      env.wait_idle(20000);
      wait_cycles(MeetTail);

      offset = bad.accept_cycle - victim.last_coef_cycle;
      if (bad.accept_cycle >= 0 && victim.last_coef_cycle >= 0) trials[int'(offset)] = 1;
      outcomes = {outcomes, $sformatf(" %0d", offset)};
      env.apb.read(RegCntJobsError, count);
      if (count != 32'(env.sb.error_beats) || count != previous + 2)
        dtq_tb_log::error($sformatf(
                          "len_error_with_desc: descriptor error %0d cycles from the last beat of %s, CNT_JOBS_ERROR %0d (up %0d), %0d metric beats with an error status",
                          offset,
                          victim.name(),
                          count,
                          count - previous,
                          env.sb.error_beats
                          ));
      expect_reg(RegIrqRaw, 32'h10, 32'h10, $sformatf(
                 "len_error_with_desc: IRQ_RAW, offset %0d", offset));
      previous = count;
    end
    expect_reg(RegCntLenError, 32'hFFFF_FFFF, 32'(MeetLast - MeetFirst + 1),
               "len_error_with_desc: CNT_LEN_ERROR");
    $display("NOTE: len_error_with_desc: descriptor transfers at%s cycles from the last beat",
             outcomes);
    expect_offsets("len_error_with_desc", trials);
  endtask

  // A cancel of the short job around its last beat. It wins up to the cycle
  // of the block report, CancelWinsLast cycles after the last beat, and is
  // dropped after it. Only LEN_ERROR counts in CNT_JOBS_ERROR and JOB_ERROR.
  task automatic test_len_error_with_cancel();
    logic   [31:0] count                     [4];
    logic   [31:0] previous                  [4];
    logic   [31:0] raw;
    int            trials                    [int];
    int            cancelled = 0;
    int            length_errors = 0;
    longint        last_cancelled = -1000;
    longint        first_length_error = 1000;
    string         outcomes = "";
    string         len_counted = "";
    bring_up();
    void'(issue(ProfileRandom, 2, 2, 0, 30, MethodDz, 0, 1, 31, 1, 1));
    env.wait_idle(20000);
    foreach (MeetCounters[i]) env.apb.read(MeetCounters[i], previous[i]);
    for (int target = MeetFirst; target <= MeetLast; target++) begin
      dtq_tb_job   victim = short_job();
      dtq_metric_t metric;
      longint      offset;
      bit          length_error;
      victim.cancel_may_win = 1;
      env.apb.write(RegIrqStatus, 32'h10);
      start_short(victim, "len_error_with_cancel");
      if (target < 0) begin
        env.issuer.cancel(victim.desc.tag, victim, 0, 0);
        wait_cycles(-target);
        victim.pause_hold = 0;
      end else begin
        victim.pause_hold = 0;
        wait_cycles(target);
        env.issuer.cancel(victim.desc.tag, victim, 0, 0);
      end
      env.wait_idle(20000);
      wait_cycles(MeetTail);

      // Outcome and the counters that follow from it
      metric       = dtq_tb_scoreboard::unpack_metric(victim.got_metric);
      offset       = victim.cancel_cycle - victim.last_coef_cycle;
      length_error = metric.status == StatusLenError;
      if (!victim.cancel_sent || !victim.met_done ||
          (metric.status != StatusCancelled && metric.status != StatusLenError)) begin
        dtq_tb_log::error($sformatf(
                          "len_error_with_cancel: cancel %0d cycles from the last beat of %s, sent %0d, metric beat %0d, status %0d",
                          offset,
                          victim.name(),
                          victim.cancel_sent,
                          victim.met_done,
                          metric.status
                          ));
        continue;
      end
      trials[int'(offset)] = 1;
      outcomes             = {outcomes, $sformatf(" %0d:%0d", offset, metric.status)};
      if (length_error) begin
        length_errors++;
        if (offset < first_length_error) first_length_error = offset;
      end else begin
        cancelled++;
        if (offset > last_cancelled) last_cancelled = offset;
      end
      foreach (MeetCounters[i]) env.apb.read(MeetCounters[i], count[i]);
      env.apb.read(RegIrqRaw, raw);
      if (count[1] != previous[1]) len_counted = {len_counted, $sformatf(" %0d", offset)};
      if (count[0] != previous[0] + 32'(length_error) || count[0] != 32'(env.sb.error_beats) ||
          count[2] != previous[2] + 32'(!length_error) ||
          count[3] != previous[3] + 32'(length_error) ||
          count[1] - previous[1] > 1 || (length_error && count[1] != previous[1] + 1) ||
          raw[4] != length_error)
        dtq_tb_log::error($sformatf(
                          "len_error_with_cancel: cancel %0d cycles from the last beat of %s, status %0d: CNT_JOBS_ERROR up %0d (%0d error beats in all), CNT_LEN_ERROR up %0d, CNT_CANCEL_DONE up %0d, CNT_CANCEL_DROP up %0d, JOB_ERROR %0d",
                          offset,
                          victim.name(),
                          metric.status,
                          count[0] - previous[0],
                          env.sb.error_beats,
                          count[1] - previous[1],
                          count[2] - previous[2],
                          count[3] - previous[3],
                          raw[4]
                          ));
      previous = count;
    end
    $display(
        "NOTE: len_error_with_cancel: %0d cancelled, %0d length errors; offset:status of each trial%s; CNT_LEN_ERROR counted at offsets%s",
        cancelled, length_errors, outcomes, len_counted);
    expect_offsets("len_error_with_cancel", trials);
    if (last_cancelled >= first_length_error)
      dtq_tb_log::error($sformatf(
                        "len_error_with_cancel: a cancel at %0d cycles from the last beat won and one at %0d lost",
                        last_cancelled,
                        first_length_error
                        ));
    if (last_cancelled != CancelWinsLast || first_length_error != CancelWinsLast + 1)
      dtq_tb_log::error($sformatf(
                        "len_error_with_cancel: the last winning cancel came %0d cycles after the last beat and the first losing one %0d, expected %0d and %0d",
                        last_cancelled,
                        first_length_error,
                        CancelWinsLast,
                        CancelWinsLast + 1
                        ));
  endtask

  // verilator lint_on IMPURE
endmodule
