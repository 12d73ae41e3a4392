// =============================================================================
// dtq_tb_pkg.sv : testbench models, scoreboard and checkers
// =============================================================================

package dtq_tb_pkg;
  import dtq_pkg::*;

`ifdef DTQ_TB_MODEL
  `include "dtq_model_dpi.svh"
`endif

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int LevScale[2][6] = '{'{40, 45, 51, 57, 64, 72}, '{57, 64, 72, 80, 90, 102}};
  localparam int StateNext[4][2] = '{'{0, 2}, '{2, 0}, '{1, 3}, '{3, 1}};
  localparam int DiagX[16] = '{0, 0, 1, 0, 1, 2, 0, 1, 2, 3, 1, 2, 3, 2, 3, 3};
  localparam int DiagY[16] = '{0, 1, 0, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 3, 2, 3};

  localparam int MetricWords = 8;
  localparam int ImageHeaderBeats = 167;
  localparam int ChromaBeats = 10;
  localparam int JointChromaBeats = 15;
  localparam int RateRowBeats = (RateRowW + 127) / 128;
  localparam int MaxCoefs = 1024;

  // The model sizes an image by its array, so every image has the 16 rows of a bank
  localparam int ImageRateRows = 16;
  localparam int ImageWords = 4 * (ImageHeaderBeats + ImageRateRows * RateRowBeats);
  localparam int JointImageWords = ImageWords + 4 * (JointChromaBeats - ChromaBeats);

  // Fixed-size arrays, because Verilator passes only these to DPI open arrays
  typedef shortint dtq_tb_block_t[MaxCoefs];
  typedef int unsigned dtq_tb_image_t[ImageWords];
  typedef int unsigned dtq_tb_joint_image_t[JointImageWords];

  // Register offsets
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqRaw = 12'h018;
  localparam logic [ApbAddrW-1:0] RegLoadAddrLo = 12'h020;
  localparam logic [ApbAddrW-1:0] RegLoadAddrHi = 12'h024;
  localparam logic [ApbAddrW-1:0] RegLoadLength = 12'h028;
  localparam logic [ApbAddrW-1:0] RegLoadCmd = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegDzOffset = 12'h030;
  localparam logic [ApbAddrW-1:0] RegImageInfo = 12'h034;
  localparam logic [ApbAddrW-1:0] RegCntJobsDone = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCntJobsError = 12'h044;
  localparam logic [ApbAddrW-1:0] RegCntCancelDone = 12'h048;
  localparam logic [ApbAddrW-1:0] RegCntCancelDrop = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegCntTidMismatch = 12'h050;
  localparam logic [ApbAddrW-1:0] RegCntLenError = 12'h054;

  localparam logic [31:0] IdValue = 32'h4454_5100;

  // LOAD_RESULT codes
  localparam int LoadNone = 0;
  localparam int LoadOk = 1;
  localparam int LoadBusError = 2;
  localparam int LoadMalformed = 3;
  localparam int LoadBadCommand = 4;

  typedef enum int {
    ReadyAlways,
    ReadyNinety,
    ReadyRandom,
    ReadyStall
  } dtq_tb_ready_e;

  typedef enum int {
    StreamLevel,
    StreamRecon,
    StreamMetric
  } dtq_tb_stream_e;

  typedef enum int {
    ProfileDense,
    ProfileRandom,
    ProfileSparse,
    ProfileSubThreshold,
    ProfileFullScale,
    ProfileZero,
    ProfileLarge
  } dtq_tb_profile_e;

  typedef enum int {
    BankInvalid,
    BankLoading,
    BankReady
  } dtq_tb_bank_e;

  // ===========================================================================
  // Error log shared by every component
  // ===========================================================================
  class dtq_tb_log;
    static int errors = 0;
    static int notes  = 0;

    static function void error(string text);
      errors++;
      if (errors <= 40) $display("ERROR: %s", text);
      if (errors == 40) $display("ERROR: further errors not printed");
    endfunction

    static function void note(string text);
      notes++;
      $display("NOTE: %s", text);
    endfunction
  endclass

  // ===========================================================================
  // Geometry and scan
  // ===========================================================================
  function automatic int region_dim(int log2);
    /*verilator no_inline_task*/
    return (log2 >= 5) ? 32 : (1 << log2);
  endfunction

  // Raster indices of the coded region in forward scan order
  function automatic void scan_order(input int width, input int height, output int order[$]);
    /*verilator no_inline_task*/
    int cgs_w = width / 4;
    int cgs_h = height / 4;
    order = {};
    for (int d = 0; d <= cgs_w + cgs_h - 2; d++) begin
      for (int cy = (d < cgs_h ? d : cgs_h - 1); cy >= 0; cy--) begin
        int cx = d - cy;
        if (cx >= cgs_w) break;
        for (int p = 0; p < 16; p++)
        order.push_back((cy * 4 + DiagY[p]) * width + cx * 4 + DiagX[p]);
      end
    end
  endfunction

  // ===========================================================================
  // Table set as the testbench sees it
  // ===========================================================================
  class dtq_tb_tables;
    int           set_id;
    int unsigned  words       [];
    int           bit_depth;
    int           cb_offset;
    int           cr_offset;
    int           ts_min_qp;
    int           cbcr_offset;
    bit           joint;
    int           chroma_qp   [3 ] [76];
    byte unsigned weights     [28] [64];
    byte unsigned dc_value    [28];
    bit           flat_lists;
    string        path;

    function int unsigned word(int beat, int index);
      return words[beat*4+index];
    endfunction

    function byte unsigned section_byte(int beat, int offset);
      int unsigned w = words[(beat*4)+offset/4];
      return byte'(w >> (8 * (offset % 4)));
    endfunction

    // Read the fields the decoder-side checker needs. The CbCr table follows
    // the Cr table, and every later section moves by the extra chroma beats.
    function bit parse();
      int moved;
      if (words.size() < ImageHeaderBeats * 4) return 0;
      if (word(0, 0) != 32'h5451_5444) return 0;
      if (word(1, 2) != ChromaBeats && word(1, 2) != JointChromaBeats) return 0;
      joint       = word(1, 2) == JointChromaBeats;
      moved       = int'(word(1, 2)) - ChromaBeats;
      bit_depth   = int'(word(2, 0) & 32'hF);
      cb_offset   = int'($signed(word(2, 1) [4:0]));
      cr_offset   = int'($signed(word(2, 2) [4:0]));
      ts_min_qp   = int'(word(2, 3) & 32'h7F);
      cbcr_offset = int'($signed(word(2, 3) [12:8]));
      for (int i = 0; i < 76; i++) begin
        chroma_qp[0][i] = int'($signed(section_byte(41, i) << 1)) >>> 1;
        chroma_qp[1][i] = int'($signed(section_byte(41, 80 + i) << 1)) >>> 1;
        chroma_qp[2][i] = joint ? int'($signed(section_byte(41, 160 + i) << 1)) >>> 1 : 0;
      end
      flat_lists = 1;
      for (int s = 0; s < 28; s++) begin
        for (int k = 0; k < 64; k++) begin
          weights[s][k] = section_byte(51 + moved + 4 * s, k);
          if (weights[s][k] != 16) flat_lists = 0;
        end
        dc_value[s] = section_byte(163 + moved, s);
        if (dc_value[s] != 16) flat_lists = 0;
      end
      return 1;
    endfunction
  endclass

  // ===========================================================================
  // Job record
  // ===========================================================================
  class dtq_tb_job;
    dtq_desc_t                 desc;
    int                        width;
    int                        height;
    int                        count;
    int                        tiles;
    dtq_tb_block_t             coef;

    // Joint jobs: coef holds the Cb region and coef_cr the Cr region, and
    // joint_coef the joint block the writer must form from them
    dtq_tb_block_t             coef_cr;
    dtq_tb_block_t             joint_coef;
    bit                        joint_sat;
    longint                    joint_orth;
    bit                        joint_formed;

    // D of a joint job by the specification's formula, once the scoreboard
    // has checked the metric beat against the two components' error
    bit                        joint_d_checked;
    longint                    joint_d_expected;

    // Expectation
    int                        exp_status;
    dtq_tb_block_t             exp_level;
    dtq_tb_block_t             exp_recon;
    int unsigned               exp_metric        [MetricWords];
    bit                        model_run;

    // A cancel may meet the block's length error, and CANCELLED is then
    // accepted in place of the forced status
    bit                        cancel_may_win;
    bit                        cancel_sent;
    longint                    cancel_cycle;
    int                        force_status;
    dtq_tb_tables              tables;
    bit                        bound;
    int unsigned               block_seed;

    // Observation
    dtq_tb_block_t             got_level;
    dtq_tb_block_t             got_recon;
    int                        lvl_beats;
    int                        rec_beats;
    bit                        lvl_skipped;
    bit                        rec_skipped;
    bit                        met_done;
    logic          [AxisW-1:0] got_metric;
    longint                    accept_cycle;
    longint                    first_coef_cycle;
    longint                    last_lvl_cycle;
    longint                    last_cycle;
    longint                    met_cycle;
    longint                    first_valid_cycle;
    bit                        completed;
    longint                    last_coef_cycle;
    longint                    first_lvl_cycle;

    // Lane probes: ring id, lane, slot and loop events of the block
    int                        job_id;
    int                        lane;
    int                        slot;
    int                        parity;
    int                        positions;
    longint                    dispatch_cycle;
    longint                    first_setup_cycle;
    longint                    first_pos_cycle;
    longint                    blk_first_cycle;
    longint                    last_pos_cycle;
    longint                    tb_push_cycle;
    int                        group;

    // Source tweaks
    logic          [ TagW-1:0] coef_tid;
    int                        coef_beats;
    bit                        coef_open;
    int                        pause_beat;
    int                        pause_cycles;
    bit                        pause_hold;

    function new(dtq_desc_t d);
      desc   = d;
      width  = region_dim(int'(d.log2w));
      height = region_dim(int'(d.log2h));
      if (d.log2w < 2) width = 4;
      if (d.log2h < 2) height = 4;
      count = width * height;
      tiles = count / 16;
      foreach (coef[i]) begin
        coef[i]       = 0;
        coef_cr[i]    = 0;
        joint_coef[i] = 0;
        got_level[i]  = 0;
        got_recon[i]  = 0;
      end
      joint_sat         = 0;
      joint_orth        = 0;
      joint_formed      = 0;
      joint_d_checked   = 0;
      joint_d_expected  = -1;
      coef_tid          = d.tag;
      coef_beats        = (d.joint != 0) ? 2 * tiles : tiles;
      coef_open         = 0;
      pause_beat        = -1;
      pause_cycles      = 0;
      pause_hold        = 0;
      first_valid_cycle = -1;
      accept_cycle      = -1;
      first_coef_cycle  = -1;
      force_status      = -1;
      cancel_cycle      = -1;
      met_cycle         = -1;
      last_coef_cycle   = -1;
      first_lvl_cycle   = -1;
      job_id            = -1;
      lane              = -1;
      slot              = -1;
      parity            = -1;
      positions         = 0;
      dispatch_cycle    = -1;
      first_setup_cycle = -1;
      first_pos_cycle   = -1;
      blk_first_cycle   = -1;
      last_pos_cycle    = -1;
      tb_push_cycle     = -1;
      group             = 0;
    endfunction

    function bit dense_32x32();
      return desc.log2w == 5 && desc.log2h == 5;
    endfunction

    function bit is_joint();
      return desc.joint != 0;
    endfunction

    // Input beat of the block: a joint block sends the Cb tile, then the Cr
    // tile, of each CG in raster order
    function logic [AxisW-1:0] coef_beat(int beat);
      if (!is_joint()) return tile(coef, beat);
      if (beat[0]) return tile(coef_cr, beat / 2);
      return tile(coef, beat / 2);
    endfunction

    function logic [AxisW-1:0] tile(ref dtq_tb_block_t values, input int beat);
      int               cgs_w = width / 4;
      int               cg_x = beat % cgs_w;
      int               cg_y = beat / cgs_w;
      logic [AxisW-1:0] data;
      for (int i = 0; i < 16; i++) begin
        int index = (cg_y * 4 + i / 4) * width + cg_x * 4 + (i % 4);
        data[16*i+:16] = (index < count) ? values[index] : 16'sd0;
      end
      return data;
    endfunction

    function void store_tile(ref dtq_tb_block_t values, input int beat,
                             input logic [AxisW-1:0] data);
      int cgs_w = width / 4;
      int cg_x = beat % cgs_w;
      int cg_y = beat / cgs_w;
      for (int i = 0; i < 16; i++) begin
        int index = (cg_y * 4 + i / 4) * width + cg_x * 4 + (i % 4);
        if (index < count) values[index] = shortint'(data[16*i+:16]);
      end
    endfunction

    function string name();
      return $sformatf(
          "tag %0d (%0dx%0d comp %0d qp %0d m%0d ts%0d sl%0d set %0d%s%s)",
          int'(desc.tag),
          1 << int'(desc.log2w),
          1 << int'(desc.log2h),
          int'(desc.comp),
          int'(desc.qp),
          int'(desc.method),
          int'(desc.ts),
          int'(desc.scaling_id),
          int'(desc.table_set),
          desc.slice_start ? " ss" : "",
          is_joint() ? $sformatf(
              " joint %0d sign %s", int'(desc.joint), desc.csign ? "-" : "+"
          ) : ""
      );
    endfunction
  endclass

  // ===========================================================================
  // Random stream of a timing component
  // ===========================================================================
  // Handshake timing draws from its own xorshift stream, seeded once at
  // construction, so the jobs of a seed stay the same when the design's timing
  // changes.
  class dtq_tb_rng;
    int unsigned state;

    function new();
      state = $urandom() | 32'h1;
    endfunction

    function void seed(int unsigned value);
      state = value | 32'h1;
      void'(range(1));
    endfunction

    function int unsigned range(int unsigned high, int unsigned low = 0);
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return low + state % (high - low + 1);
    endfunction
  endclass

  // ===========================================================================
  // Ready pattern of a sink or slave
  // ===========================================================================
  class dtq_tb_ready_gen;
    dtq_tb_ready_e mode    = ReadyAlways;
    int            percent = 50;
    dtq_tb_rng     rng     = new();

    function bit next();
      case (mode)
        ReadyAlways: return 1;
        ReadyNinety: return rng.range(99) < 90;
        ReadyRandom: return rng.range(99) < percent;
        default:     return 0;
      endcase
    endfunction
  endclass

  typedef class dtq_tb_scoreboard;

  // ===========================================================================
  // Transform source
  // ===========================================================================
  class dtq_tb_source;
    virtual dtq_tb_if     vif;
    mailbox #(dtq_tb_job) blocks          = new();
    dtq_tb_rng            rng             = new();
    int                   gap_percent     = 0;
    bit                   hold            = 0;
    bit                   abort_req       = 0;
    bit                   busy            = 0;
    int                   beats_sent      = 0;
    longint               last_beat_cycle = 0;

    function new(virtual dtq_tb_if v);
      vif = v;
    endfunction

    function void push(dtq_tb_job job);
      void'(blocks.try_put(job));
    endfunction

    function void flush();
      dtq_tb_job job;
      while (blocks.try_get(
          job
      )) begin
      end
    endfunction

    task run();
      dtq_tb_job job;
      int        beat = 0;
      int        pause_left = 0;
      bit        fire = 0;
      bit        taken;
      vif.coef_tvalid = 0;
      vif.coef_tdata  = '0;
      vif.coef_tid    = '0;
      vif.coef_tlast  = 0;
      vif.coef_tuser  = 0;
      forever begin
        @(negedge vif.clk);
        if (fire) begin
          beats_sent++;
          last_beat_cycle = longint'(vif.cycle) - 1;
          if (beat == 0 && job.first_coef_cycle < 0) job.first_coef_cycle = longint'(vif.cycle) - 1;
          beat++;
          if (beat == job.coef_beats) begin
            job.last_coef_cycle = longint'(vif.cycle) - 1;
            job                 = null;
            busy                = 0;
          end
        end
        taken = fire;
        fire  = 0;
        if (abort_req) begin
          job       = null;
          busy      = 0;
          abort_req = 0;
        end
        if (job == null && !hold && blocks.try_get(job)) begin
          beat       = 0;
          busy       = 1;
          pause_left = job.pause_cycles;
        end

        // A pause before a set beat, for a number of cycles or while the test
        // holds it, never while a beat is offered. Random gaps fall before any
        // beat of a block, the first included, and an offered beat is held
        // until it is taken.
        if (job != null && beat == job.pause_beat && (pause_left > 0 || job.pause_hold) &&
            (taken || !vif.coef_tvalid)) begin
          if (pause_left > 0) pause_left--;
          vif.coef_tvalid = 0;
        end else if (job != null && ((vif.coef_tvalid && !taken) || gap_percent == 0 || rng.range(
                99
            ) >= gap_percent)) begin
          vif.coef_tvalid = 1;
          vif.coef_tdata  = job.coef_beat(beat);
          vif.coef_tid    = job.coef_tid;
          vif.coef_tlast  = (beat == job.coef_beats - 1) && !job.coef_open;
          vif.coef_tuser  = (beat == 0);
        end else begin
          vif.coef_tvalid = 0;
        end
        #1;
        fire = vif.coef_tvalid && vif.coef_tready;
      end
    endtask
  endclass

  // ===========================================================================
  // Mode-decision issuer: descriptors and cancels
  // ===========================================================================
  class dtq_tb_issuer;
    virtual dtq_tb_if                vif;
    dtq_tb_scoreboard                sb;
    dtq_tb_source                    src;
    mailbox #(dtq_tb_job)            jobs                = new();
    dtq_tb_rng                       rng                 = new();
    int                              gap_percent         = 0;
    bit                              flush_req           = 0;
    int                              pending             = 0;

    // Cancel requests
    dtq_tb_job                       cancel_job     [$];
    int                              cancel_delay   [$];
    bit                              cancel_on_valid[$];
    logic                 [TagW-1:0] cancel_tag     [$];

    function new(virtual dtq_tb_if v, dtq_tb_scoreboard s, dtq_tb_source c);
      vif = v;
      sb  = s;
      src = c;
    endfunction

    function void push(dtq_tb_job job);
      pending++;
      void'(jobs.try_put(job));
    endfunction

    // Cancel at once, or a number of cycles after the job's first TVALID
    function void cancel(logic [TagW-1:0] tag, dtq_tb_job job, bit on_valid, int delay);
      cancel_tag.push_back(tag);
      cancel_job.push_back(job);
      cancel_on_valid.push_back(on_valid);
      cancel_delay.push_back(delay);
    endfunction

    function void flush();
      dtq_tb_job job;
      flush_req = 1;
      while (jobs.try_get(job)) pending--;
      cancel_tag      = {};
      cancel_job      = {};
      cancel_on_valid = {};
      cancel_delay    = {};
    endfunction

    task run();
      fork
        run_desc();
        run_cancel();
      join
    endtask

    task run_desc();
      dtq_tb_job job;
      bit        fire = 0;
      vif.desc_valid = 0;
      vif.desc       = '0;
      forever begin
        @(negedge vif.clk);
        if (fire) begin
          job.accept_cycle = longint'(vif.cycle) - 1;
          sb.accepted(job);
          src.push(job);
          job = null;
          pending--;
        end
        fire = 0;
        if (flush_req) begin
          if (job != null) pending--;
          job       = null;
          flush_req = 0;
        end
        if (job == null && rng.range(99) >= gap_percent) void'(jobs.try_get(job));
        vif.desc_valid = (job != null);
        vif.desc       = (job != null) ? job.desc : '0;
        #1;
        fire = vif.desc_valid && vif.desc_ready;
      end
    endtask

    task run_cancel();
      bit fire = 0;
      int wait_cycles = 0;
      vif.cancel_valid = 0;
      vif.cancel_tag   = '0;
      forever begin
        @(negedge vif.clk);
        if (fire) begin
          if (cancel_job[0] != null) begin
            cancel_job[0].cancel_sent  = 1;
            cancel_job[0].cancel_cycle = longint'(vif.cycle) - 1;
          end
          void'(cancel_tag.pop_front());
          void'(cancel_job.pop_front());
          void'(cancel_on_valid.pop_front());
          void'(cancel_delay.pop_front());
          wait_cycles = 0;
        end
        fire             = 0;
        vif.cancel_valid = 0;
        if (cancel_tag.size() > 0) begin
          if (!cancel_on_valid[0]) begin
            vif.cancel_valid = 1;
          end else if (cancel_job[0] != null && cancel_job[0].first_valid_cycle >= 0) begin
            if (wait_cycles >= cancel_delay[0]) vif.cancel_valid = 1;
            wait_cycles++;
          end else if (sees_valid(cancel_tag[0])) begin
            // First TVALID is visible in this cycle, so a cancel now meets it
            if (cancel_delay[0] == 0) vif.cancel_valid = 1;
            wait_cycles = 1;
            if (cancel_job[0] != null) cancel_job[0].first_valid_cycle = longint'(vif.cycle);
          end
          vif.cancel_tag = cancel_tag[0];
        end
        #1;
        fire = vif.cancel_valid && vif.cancel_ready;
      end
    endtask

    function bit sees_valid(logic [TagW-1:0] tag);
      return (vif.lvl_tvalid && vif.lvl_tid == tag) || (vif.rec_tvalid && vif.rec_tid == tag) ||
          (vif.met_tvalid && vif.met_tid == tag);
    endfunction
  endclass

  // ===========================================================================
  // Output sinks: residual coder, inverse transform, mode decision
  // ===========================================================================
  class dtq_tb_sink;
    virtual dtq_tb_if vif;
    dtq_tb_scoreboard sb;
    dtq_tb_stream_e   kind;
    dtq_tb_ready_gen  ready           = new();
    longint           beats           = 0;
    longint           last_beat_cycle = 0;

    function new(virtual dtq_tb_if v, dtq_tb_scoreboard s, dtq_tb_stream_e k);
      vif  = v;
      sb   = s;
      kind = k;
    endfunction

    function void set_ready(bit value);
      case (kind)
        StreamLevel: vif.lvl_tready = value;
        StreamRecon: vif.rec_tready = value;
        default:     vif.met_tready = value;
      endcase
    endfunction

    task run();
      logic             valid;
      logic             rdy;
      logic [AxisW-1:0] data;
      logic [ TagW-1:0] tid;
      logic             last;
      set_ready(0);
      forever begin
        @(negedge vif.clk);
        set_ready(vif.rst_n ? ready.next() : 1'b0);
        #1;
        case (kind)
          StreamLevel: begin
            valid = vif.lvl_tvalid;
            rdy   = vif.lvl_tready;
            data  = vif.lvl_tdata;
            tid   = vif.lvl_tid;
            last  = vif.lvl_tlast;
          end
          StreamRecon: begin
            valid = vif.rec_tvalid;
            rdy   = vif.rec_tready;
            data  = vif.rec_tdata;
            tid   = vif.rec_tid;
            last  = vif.rec_tlast;
          end
          default: begin
            valid = vif.met_tvalid;
            rdy   = vif.met_tready;
            data  = vif.met_tdata;
            tid   = vif.met_tid;
            last  = vif.met_tlast;
          end
        endcase
        if (valid === 1'b1) sb.saw_valid(tid, longint'(vif.cycle));
        if (valid === 1'b1 && rdy) begin
          beats++;
          last_beat_cycle = longint'(vif.cycle);
          sb.observe(kind, data, tid, last, longint'(vif.cycle));
        end
      end
    endtask
  endclass

  // ===========================================================================
  // APB4 master
  // ===========================================================================
  class dtq_tb_apb;
    virtual dtq_tb_if vif;
    semaphore         lock               = new(1);
    int               timeouts           = 0;

    // CNT_JOBS_ERROR cleared since the last reset, by its own write or by CTRL
    bit               jobs_error_cleared = 0;

    function new(virtual dtq_tb_if v);
      vif         = v;
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = 4'hF;
      vif.pprot   = 3'b000;
    endfunction

    task access (bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata,
                 output logic [31:0] rdata, output bit slverr, input int limit = 1000);
      int waited = 0;
      lock.get();
      if (write && (addr[ApbAddrW-1:2] == RegCntJobsError[ApbAddrW-1:2] ||
                    (addr[ApbAddrW-1:2] == RegCtrl[ApbAddrW-1:2] && wdata[0])))
        jobs_error_cleared = 1;
      @(negedge vif.clk);
      vif.psel    = 1;
      vif.penable = 0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = wdata;
      vif.pstrb   = 4'hF;
      @(negedge vif.clk);
      vif.penable = 1;
      forever begin
        #1;
        if (vif.pready === 1'b1) break;
        @(negedge vif.clk);
        waited++;
        if (waited > limit) begin
          dtq_tb_log::error($sformatf("APB access to 0x%03x never completed", addr));
          timeouts++;
          break;
        end
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      @(negedge vif.clk);
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      lock.put();
    endtask

    task write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
      logic [31:0] unused;
      bit          slverr;
      access (1, addr, data, unused, slverr);
      if (slverr) dtq_tb_log::error($sformatf("APB write to 0x%03x gave PSLVERR", addr));
    endtask

    task read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
      bit slverr;
      access (0, addr, '0, data, slverr);
      if (slverr) dtq_tb_log::error($sformatf("APB read of 0x%03x gave PSLVERR", addr));
      if ($isunknown(data)) dtq_tb_log::error($sformatf("APB read of 0x%03x returned X", addr));
    endtask
  endclass

  // ===========================================================================
  // AXI4 memory slave serving table images
  // ===========================================================================
  class dtq_tb_axi_mem;
    virtual dtq_tb_if       vif;
    int unsigned            mem[longint];
    dtq_tb_ready_gen        ar_ready        = new();
    dtq_tb_rng              rng             = new();
    int                     latency_min     = 4;
    int                     latency_max     = 12;
    int                     gap_percent     = 0;
    longint                 error_addr      = -1;
    logic             [1:0] error_resp      = 2'b10;
    int                     bursts          = 0;
    int                     beats           = 0;
    int                     errors_sent     = 0;
    int                     max_outstanding = 0;
    int                     protocol_errors = 0;

    typedef struct {
      longint addr;
      int     len;
      int     id;
      longint due;
    } burst_t;
    burst_t pending[$];

    function new(virtual dtq_tb_if v);
      vif = v;
    endfunction

    function void write_image(longint base, int unsigned words[]);
      for (int i = 0; i < words.size(); i++) mem[(base>>2)+i] = words[i];
    endfunction

    task run();
      fork
        run_ar();
        run_r();
      join
    endtask

    task run_ar();
      bit fire = 0;
      vif.arready = 0;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) pending = {};
        vif.arready = vif.rst_n && ar_ready.next();
        #1;

        // Capture the address while it is presented, ahead of the edge
        fire = (vif.arvalid === 1'b1) && vif.arready;
        if (fire) begin
          burst_t b;
          b.addr = longint'(vif.araddr);
          b.len  = int'(vif.arlen) + 1;
          b.id   = int'(vif.arid);
          b.due  = longint'(vif.cycle) + 1 + rng.range(latency_max, latency_min);
          pending.push_back(b);
          bursts++;
          if (pending.size() > max_outstanding) max_outstanding = pending.size();
          check_ar();
        end
      end
    endtask

    function void check_ar();
      if (vif.arsize != 3'b100 || vif.arburst != 2'b01 || vif.arid != '0) begin
        protocol_errors++;
        dtq_tb_log::error(
            $sformatf("AXI AR with size %0d burst %0d id %0d", vif.arsize, vif.arburst, vif.arid));
      end
      if (vif.araddr[3:0] != 4'h0) begin
        protocol_errors++;
        dtq_tb_log::error($sformatf("AXI AR address 0x%0h not 16-byte aligned", vif.araddr));
      end
      if ((vif.araddr >> 12) != ((vif.araddr + 16 * (vif.arlen + 1) - 1) >> 12)) begin
        protocol_errors++;
        dtq_tb_log::error($sformatf("AXI burst at 0x%0h crosses 4 KB", vif.araddr));
      end
    endfunction

    task run_r();
      bit fire = 0;
      int beat = 0;
      vif.rvalid = 0;
      vif.rdata  = '0;
      vif.rresp  = 2'b00;
      vif.rlast  = 0;
      vif.rid    = '0;
      forever begin
        @(negedge vif.clk);
        if (fire) begin
          beats++;
          beat++;
          if (beat == pending[0].len) begin
            void'(pending.pop_front());
            beat = 0;
          end
        end
        fire = 0;
        if (!vif.rst_n) begin
          pending = {};
          beat    = 0;
        end
        if (pending.size() > 0 && longint'(vif.cycle) >= pending[0].due && (vif.rvalid || rng.range(
                99
            ) >= gap_percent)) begin
          longint addr = pending[0].addr + 16 * beat;
          vif.rvalid = 1;
          for (int k = 0; k < 4; k++) begin
            longint index = (addr >> 2) + k;
            vif.rdata[32*k+:32] = mem.exists(index) ? mem[index] : 32'hDEAD_BEEF;
          end
          vif.rresp = (error_addr >= 0 && addr <= error_addr && error_addr < addr + 16) ?
              error_resp : 2'b00;
          vif.rlast = (beat == pending[0].len - 1);
          vif.rid = AxiIdW'(pending[0].id);
        end else begin
          vif.rvalid = 0;
          vif.rlast  = 0;
        end
        #1;
        fire = vif.rvalid && vif.rready;
        if (fire && vif.rresp != 2'b00) errors_sent++;
      end
    endtask
  endclass

  // ===========================================================================
  // Reference model calls
  // ===========================================================================
  class dtq_tb_model;
    static bit present = 0;

    static function int set_image(int set_id, int unsigned words[]);
`ifdef DTQ_TB_MODEL
      dtq_tb_image_t       image;
      dtq_tb_joint_image_t joint_image;
      present = 1;
      if (words.size() == JointImageWords) begin
        foreach (joint_image[i]) joint_image[i] = words[i];
        return dtq_model_set_image(set_id, joint_image);
      end
      if (words.size() != ImageWords) begin
        dtq_tb_log::error($sformatf(
                          "image of %0d words, the model call takes %0d or %0d",
                          words.size(),
                          ImageWords,
                          JointImageWords
                          ));
        return -1;
      end
      foreach (image[i]) image[i] = words[i];
      return dtq_model_set_image(set_id, image);
`else
      return -1;
`endif
    endfunction

    static function void clear();
`ifdef DTQ_TB_MODEL
      dtq_model_clear();
`endif
    endfunction

    static function void set_dz(int intra, int inter);
`ifdef DTQ_TB_MODEL
      dtq_model_set_dz(intra, inter);
`endif
    endfunction

    static function bit job(dtq_tb_job j, int set_id);
`ifdef DTQ_TB_MODEL
      int unsigned metric[MetricWords];
      j.exp_status = dtq_model_joint_job(
          set_id,
          int'(j.desc.tag),
          int'(j.desc.log2w),
          int'(j.desc.log2h),
          int'(j.desc.comp),
          int'(j.desc.qp),
          int'(j.desc.intra),
          int'(j.desc.ts),
          int'(j.desc.scaling_id),
          int'(j.desc.method),
          int'(j.desc.joint),
          int'(j.desc.csign),
          j.coef,
          j.coef_cr,
          j.exp_level,
          j.exp_recon,
          metric
      );
      for (int i = 0; i < MetricWords; i++) j.exp_metric[i] = metric[i];
      j.model_run = 1;
      return 1;
`else
      j.model_run = 0;
      return 0;
`endif
    endfunction

    static function bit rate(dtq_tb_job j, int set_id, ref dtq_tb_block_t levels,
                             output int unsigned r);
`ifdef DTQ_TB_MODEL
      int status = dtq_model_joint_rate(
          set_id,
          int'(j.desc.log2w),
          int'(j.desc.log2h),
          int'(j.desc.comp),
          int'(j.desc.qp),
          int'(j.desc.intra),
          int'(j.desc.ts),
          int'(j.desc.scaling_id),
          int'(j.desc.method),
          int'(j.desc.joint),
          int'(j.desc.csign),
          levels,
          r
      );
      return status == 0;
`else
      r = 0;
      return 0;
`endif
    endfunction

    static function longint unsigned lambda(dtq_tb_job j, int set_id);
`ifdef DTQ_TB_MODEL
      return dtq_model_joint_lambda(
          set_id,
          int'(j.desc.log2w),
          int'(j.desc.log2h),
          int'(j.desc.comp),
          int'(j.desc.qp),
          int'(j.desc.intra),
          int'(j.desc.ts),
          int'(j.desc.scaling_id),
          int'(j.desc.method),
          int'(j.desc.joint),
          int'(j.desc.csign)
      );
`else
      return 0;
`endif
    endfunction

    // Joint block of a job from its Cb and Cr regions
    static function bit joint_block(dtq_tb_job j);
`ifdef DTQ_TB_MODEL
      int              sat;
      longint unsigned orth;
      dtq_model_joint_block(int'(j.desc.joint), int'(j.desc.csign), j.count, j.coef, j.coef_cr,
                            j.joint_coef, sat, orth);
      j.joint_sat    = sat != 0;
      j.joint_orth   = orth;
      j.joint_formed = 1;
      return 1;
`else
      return 0;
`endif
    endfunction
  endclass

  // ===========================================================================
  // Joint Cb-Cr coefficient, written from the definition
  // ===========================================================================
  class dtq_tb_joint;
    // One position by the remainder rule: the numerator t, the divisor k,
    // the stored coefficient, its remainder, whether it saturated and the
    // orthogonal term u. Mode 2 keeps its one clipped case (t = 65535) exact
    // and never saturates, and a saturated position keeps no remainder.
    static function void remainder(int mode, bit csign, int cb, int cr, output int t, output int k,
                                   output int coef, output int rho, output bit sat,
                                   output longint u);
      int s = csign ? -1 : 1;
      int c;
      case (mode)
        JointMode2: begin
          t = cb + s * cr;
          u = longint'(cb - s * cr);
          k = 2;
        end
        JointMode3: begin
          t = 4 * cr + 2 * s * cb;
          u = longint'(cr - 2 * s * cb);
          k = 5;
        end
        default: begin
          t = 4 * cb + 2 * s * cr;
          u = longint'(cb - 2 * s * cr);
          k = 5;
        end
      endcase
      c    = (t < 0) ? -((-t + k / 2) / k) : (t + k / 2) / k;
      coef = (c > 32767) ? 32767 : (c < -32768) ? -32768 : c;
      sat  = coef != c && mode != JointMode2;
      rho  = sat ? 0 : t - k * coef;
    endfunction

    // One position: the saturated joint coefficient, whether it saturated,
    // and the orthogonal numerator
    static function void position(int mode, bit csign, int cb, int cr, output int coef,
                                  output bit sat, output longint unsigned orth);
      int     t;
      int     k;
      int     rho;
      longint u;
      remainder(mode, csign, cb, cr, t, k, coef, rho, sat, u);
      orth = longint'(u * u);
    endfunction

    // Four times the two components' squared error of one position: Cb and
    // Cr against the mode's reconstruction of both from the joint
    // reconstruction r (rCb, rCr = r, s r or s r / 2, doubled to stay integer)
    static function longint error4(int mode, bit csign, int cb, int cr, int r);
      longint s = csign ? -1 : 1;
      longint cb_error;
      longint cr_error;
      case (mode)
        JointMode2: begin
          cb_error = 2 * (longint'(cb) - longint'(r));
          cr_error = 2 * (longint'(cr) - s * longint'(r));
        end
        JointMode3: begin
          cb_error = 2 * longint'(cb) - s * longint'(r);
          cr_error = 2 * (longint'(cr) - longint'(r));
        end
        default: begin
          cb_error = 2 * (longint'(cb) - longint'(r));
          cr_error = 2 * longint'(cr) - s * longint'(r);
        end
      endcase
      return cb_error * cb_error + cr_error * cr_error;
    endfunction

    // D of a joint job from its Cb and Cr input and its emitted joint
    // reconstruction: the floor of the two components' error over the coded
    // region, and the specification's D from E, P, Q and orth, which equals
    // it on a block without saturation and is below it on a block with it
    static function void distortion(dtq_tb_job j, ref dtq_tb_block_t recon, output longint error,
                                    output longint formula, output bit sat, output longint e,
                                    output longint p, output longint q, output longint orth);
      int     mode = int'(j.desc.joint);
      longint four_error = 0;
      longint numerator;
      e    = 0;
      p    = 0;
      q    = 0;
      orth = 0;
      sat  = 0;
      for (int i = 0; i < j.count; i++) begin
        int     t;
        int     k;
        int     coef;
        int     rho;
        bit     clipped;
        longint u;
        longint r = longint'(recon[i]);
        remainder(mode, j.desc.csign, int'(j.coef[i]), int'(j.coef_cr[i]), t, k, coef, rho, clipped,
                  u);
        sat |= clipped;
        e += (longint'(coef) - r) * (longint'(coef) - r);
        p += 2 * longint'(k) * longint'(rho) * longint'(coef) + longint'(rho) * longint'(rho);
        q += longint'(rho) * r;
        orth += u * u;
        four_error += error4(mode, j.desc.csign, int'(j.coef[i]), int'(j.coef_cr[i]), int'(r));
      end
      error = four_error / 4;
      if (mode == JointMode2) begin
        numerator = 4 * e + p - 4 * q + orth;
        formula   = (numerator >= 0) ? numerator / 2 : -((1 - numerator) / 2);
      end else begin
        numerator = 25 * e + p - 10 * q + 4 * orth;
        formula   = (numerator >= 0) ? numerator / 20 : -((19 - numerator) / 20);
      end
    endfunction

    // Whole block against the model's joint block; returns the mismatch count
    static function int check(dtq_tb_job j);
      int              bad = 0;
      bit              any_sat = 0;
      longint unsigned total = 0;
      for (int i = 0; i < j.count; i++) begin
        int              c;
        bit              sat;
        longint unsigned orth;
        position(int'(j.desc.joint), j.desc.csign, int'(j.coef[i]), int'(j.coef_cr[i]), c, sat,
                 orth);
        any_sat |= sat;
        total += orth;
        if (c != int'(j.joint_coef[i])) begin
          if (bad == 0)
            dtq_tb_log::error($sformatf(
                              "joint coefficient at %0d: model %0d, definition %0d (Cb %0d, Cr %0d), %s",
                              i,
                              j.joint_coef[i],
                              c,
                              j.coef[i],
                              j.coef_cr[i],
                              j.name()
                              ));
          bad++;
        end
      end
      if (any_sat != j.joint_sat || total != j.joint_orth) begin
        dtq_tb_log::error($sformatf(
                          "joint block: model sat %0d orth %0d, definition sat %0d orth %0d, %s",
                          j.joint_sat,
                          j.joint_orth,
                          any_sat,
                          total,
                          j.name()
                          ));
        bad++;
      end
      return bad;
    endfunction

    // Field errors that the joint fields alone give a descriptor bound to a set
    static function bit field_error(dtq_desc_t d, dtq_tb_tables t);
      if (d.joint == JointNone) return 0;
      if (d.comp == 0 || d.comp == 3) return 1;
      if ((d.joint == JointMode1 || d.joint == JointMode2) && d.comp != 1) return 1;
      if (d.joint == JointMode3 && d.comp != 2) return 1;
      if (d.joint != JointMode2 && !d.intra) return 1;
      return t == null || !t.joint;
    endfunction
  endclass

  // ===========================================================================
  // Decoder-side reconstruction, written from the normative rule
  // ===========================================================================
  class dtq_tb_decoder;
    static function int clip3(int low, int high, int value);
      return (value < low) ? low : (value > high) ? high : value;
    endfunction

    // qP' of a job with its table set
    static function int job_qp(dtq_tb_tables t, dtq_desc_t d);
      int offset = 6 * (t.bit_depth - 8);
      int qp = int'(d.qp);
      int result;
      if (d.comp == 0) begin
        result = qp + offset;
      end else if (d.joint == JointMode2) begin
        int qpi = clip3(-offset, 63, qp);
        int qpc = t.chroma_qp[2][qpi+offset];
        result = clip3(-offset, 63, qpc + t.cbcr_offset) + offset;
      end else begin
        int qpi = clip3(-offset, 63, qp);
        int qpc = t.chroma_qp[d.comp-1][qpi+offset];
        int comp_offset = (d.comp == 1) ? t.cb_offset : t.cr_offset;
        result = clip3(-offset, 63, qpc + comp_offset) + offset;
      end
      if (d.ts && result < t.ts_min_qp) result = t.ts_min_qp;
      return result;
    endfunction

    // Reconstruct a block of levels; weights are flat (16) and checked by the caller
    static function void decode(dtq_tb_tables t, dtq_tb_job j, ref dtq_tb_block_t levels,
                                ref dtq_tb_block_t recon);
      int     order                                                          [$];
      bit     dq = (j.desc.method == MethodDq) && !j.desc.ts;
      int     qp = job_qp(t, j.desc);
      int     qp_q = dq ? qp + 1 : qp;
      int     sum = int'(j.desc.log2w) + int'(j.desc.log2h);
      int     gamma = (!j.desc.ts && sum[0]) ? 1 : 0;
      int     shift = j.desc.ts ? 10 : t.bit_depth + gamma + sum / 2 - 5;
      int     shift_q = dq ? shift + 1 : shift;
      longint scale = 16 * (longint'(LevScale[gamma][qp_q%6]) << (qp_q / 6));
      int     last = -1;
      int     state = 0;
      scan_order(j.width, j.height, order);
      for (int k = 0; k < order.size(); k++) if (levels[order[k]] != 0) last = k;
      for (int k = 0; k < j.count; k++) recon[k] = 0;
      for (int k = last; k >= 0; k--) begin
        int     q = levels[order[k]];
        int     mag = (q < 0) ? -q : q;
        longint dz;
        longint value;
        if (dq) dz = (q == 0) ? 0 : (q > 0 ? 1 : -1) * (2 * mag - (state > 1 ? 1 : 0));
        else dz = q;
        value           = (dz * scale + (longint'(1) << (shift_q - 1))) >>> shift_q;
        recon[order[k]] = shortint'((value < -32768) ? -32768 : (value > 32767) ? 32767 : value);
        if (dq) state = StateNext[state][mag&1];
      end
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard and invariant checkers
  // ===========================================================================
  class dtq_tb_scoreboard;
    dtq_tb_job    jobs             [      $];
    dtq_tb_job    waiting          [      $];
    int           ptr              [      3];
    dtq_tb_tables sets             [     16];
    int           completed                       = 0;
    int           accepted_jobs                   = 0;
    int           compared                        = 0;
    int           decoder_checked                 = 0;
    int           decoder_skipped                 = 0;
    int           cost_checked                    = 0;
    int           joint_jobs                      = 0;
    int           joint_mismatches                = 0;
    int           joint_saturated                 = 0;
    int           joint_d_checked                 = 0;
    int           joint_d_sat                     = 0;
    int           joint_d_wrong                   = 0;
    int           parity_checked                  = 0;
    int           cancels_honoured                = 0;
    int           cancels_lost                    = 0;
    int           early_completions               = 0;

    // Metric beats with a status other than OK and CANCELLED since the last reset
    int           error_beats                     = 0;
    int           flushed                         = 0;
    longint       coefs_done                      = 0;
    longint       last_activity                   = 0;
    bit           check_model                     = 1;
    int           dump_fd                         = 0;

    // Job ids are ring indices given in issue order from 0 after reset, so
    // the testbench knows each job's id from its place in the descriptor order
    int           admitted                        = 0;
    dtq_tb_job    by_id            [NumJobs] [$];

    // Table banks and the loader, as the register interface defines them
    dtq_tb_bank_e bank_state       [      2]      = '{BankInvalid, BankInvalid};
    int           bank_set         [      2]      = '{0, 0};
    dtq_tb_tables bank_tables      [      2];
    int           active_bank                     = 0;
    int           load_bank                       = -1;
    dtq_tb_tables load_tables;
    int           swaps                           = 0;

    // Image that the model holds under each set id
    dtq_tb_tables model_image      [     16];

    function void flush();
      foreach (jobs[i]) begin
        if (!jobs[i].completed) flushed++;
        jobs[i].completed = 1;
      end
      jobs        = {};
      waiting     = {};
      ptr         = '{0, 0, 0};
      admitted    = 0;
      error_beats = 0;
      foreach (by_id[i]) by_id[i] = {};
      bank_state     = '{BankInvalid, BankInvalid};
      bank_tables[0] = null;
      bank_tables[1] = null;
      active_bank    = 0;
      load_bank      = -1;
      load_tables    = null;
    endfunction

    function int outstanding();
      int n = 0;
      foreach (jobs[i]) if (!jobs[i].completed) n++;
      return n;
    endfunction

    function dtq_tb_job find_tag(logic [TagW-1:0] tag);
      foreach (jobs[i]) if (!jobs[i].completed && jobs[i].desc.tag == tag) return jobs[i];
      return null;
    endfunction

    // Owner of a lane record: the oldest job with that id still incomplete
    function dtq_tb_job job_of_id(int id);
      foreach (by_id[id][i]) if (!by_id[id][i].completed) return by_id[id][i];
      if (by_id[id].size() > 0) return by_id[id][$];
      return null;
    endfunction

    // Bank holding a set ready, the active bank first; -1 if none
    function int ready_bank(int set_id);
      if (bank_state[active_bank] == BankReady && bank_set[active_bank] == set_id)
        return active_bank;
      if (bank_state[1-active_bank] == BankReady && bank_set[1-active_bank] == set_id)
        return 1 - active_bank;
      return -1;
    endfunction

    // LOAD_CMD with START: refused while a LOAD is in progress, else the
    // inactive bank starts loading and loses the set it held
    function bit load_accept(int set_id, dtq_tb_tables t);
      if (load_bank >= 0) return 0;
      load_bank              = 1 - active_bank;
      bank_state[load_bank]  = BankLoading;
      bank_set[load_bank]    = set_id;
      bank_tables[load_bank] = null;
      load_tables            = t;
      return 1;
    endfunction

    // LOAD finished: the bank is ready on OK and invalid on any error, and a
    // waiting slice start binds only now
    function void load_finish(int result);
      if (load_bank < 0) return;
      if (result == LoadOk) begin
        bank_state[load_bank]  = BankReady;
        bank_tables[load_bank] = load_tables;
      end else begin
        bank_state[load_bank]  = BankInvalid;
        bank_tables[load_bank] = null;
      end
      load_bank   = -1;
      load_tables = null;
      bind_waiting();
    endfunction

    // Register an image with the model under its set id when the model holds another
    function bit use_image(int set_id, dtq_tb_tables t);
      if (t == null) return 0;
      if (model_image[set_id] == t) return 1;
      model_image[set_id] = null;
      if (dtq_tb_model::set_image(set_id, t.words) != 0) begin
        dtq_tb_log::error($sformatf("model refused the image of set %0d", set_id));
        return 0;
      end
      model_image[set_id] = t;
      return 1;
    endfunction

    // Descriptor transfer: bind in order, unless an earlier one still waits
    function void accepted(dtq_tb_job job);
      last_activity = job.accept_cycle;
      accepted_jobs++;
      job.job_id = admitted % NumJobs;
      admitted++;
      while (by_id[job.job_id].size() > 0 && by_id[job.job_id][0].completed)
      void'(by_id[job.job_id].pop_front());
      by_id[job.job_id].push_back(job);
      jobs.push_back(job);
      waiting.push_back(job);
      bind_waiting();
    endfunction

    // A slice start whose set no bank holds ready waits in the input register,
    // and later descriptors bind after it
    function void bind_waiting();
      while (waiting.size() > 0) begin
        dtq_tb_job job = waiting[0];
        if (job.desc.slice_start) begin
          int bank = ready_bank(int'(job.desc.table_set));
          if (bank < 0) return;
          if (bank != active_bank) swaps++;
          active_bank = bank;
        end
        void'(waiting.pop_front());
        bind_job(job);
        try_complete(job);
      end
    endfunction

    // Bind to the active bank and ask the model
    function void bind_job(dtq_tb_job job);
      int set_id = int'(job.desc.table_set);
      job.bound = 1;
      if (bank_state[active_bank] != BankReady || bank_set[active_bank] != set_id || !use_image(
              set_id, bank_tables[active_bank]
          )) begin
        job.exp_status = StatusTableError;
        job.model_run  = 1;
        for (int i = 0; i < MetricWords; i++) job.exp_metric[i] = 0;
        job.exp_metric[0] = {20'd0, 4'(StatusTableError), job.desc.tag};
        return;
      end
      job.tables = bank_tables[active_bank];
      if (!dtq_tb_model::job(job, set_id)) job.exp_status = StatusOk;

      // Size errors come before field errors, so a joint field error leaves
      // the model one of the two
      if (dtq_tb_joint::field_error(
              job.desc, job.tables
          ) && job.exp_status != StatusSizeError && job.exp_status != StatusFieldError)
        dtq_tb_log::error($sformatf(
                          "model status %0d for a joint descriptor that breaks a joint rule, %s",
                          job.exp_status,
                          job.name()
                          ));
      if (job.is_joint() && job.exp_status == StatusOk) begin
        joint_jobs++;
        if (!dtq_tb_model::joint_block(job))
          dtq_tb_log::error($sformatf("no joint block from the model, %s", job.name()));
        else if (dtq_tb_joint::check(job) != 0) joint_mismatches++;
      end
      if (job.exp_status == StatusOk && job.force_status >= 0) begin
        job.exp_status = job.force_status;
        for (int i = 0; i < MetricWords; i++) job.exp_metric[i] = 0;
        job.exp_metric[0] = {20'd0, 4'(job.force_status), job.desc.tag};
      end
    endfunction

    function void saw_valid(logic [TagW-1:0] tag, longint cycle);
      dtq_tb_job job = find_tag(tag);
      if (job != null && job.first_valid_cycle < 0) job.first_valid_cycle = cycle;
    endfunction

    function bit expects_tiles(dtq_tb_job job);
      return job.exp_status == StatusOk;
    endfunction

    function void observe(dtq_tb_stream_e kind, logic [AxisW-1:0] data, logic [TagW-1:0] tid,
                          logic last, longint cycle);
      dtq_tb_job job;
      int        k = int'(kind);
      last_activity = cycle;
      if (kind == StreamMetric) begin
        int status = int'(unpack_metric(data).status);
        if (status != StatusOk && status != StatusCancelled) error_beats++;
        if (ptr[k] >= jobs.size()) begin
          dtq_tb_log::error($sformatf("metric beat for tag %0d with no job outstanding", tid));
          return;
        end
        job = jobs[ptr[k]];
        ptr[k]++;
        if (tid != job.desc.tag)
          dtq_tb_log::error($sformatf("metric beat TID %0d, expected %s", tid, job.name()));
        if (last !== 1'b1)
          dtq_tb_log::error($sformatf("metric beat without TLAST, %s", job.name()));
        job.got_metric = data;
        job.met_done   = 1;
        job.met_cycle  = cycle;
        if (cycle > job.last_cycle) job.last_cycle = cycle;

        // A job that reports an error or a cancel sends no tiles
        if (unpack_metric(data).status != StatusOk) begin
          job.lvl_skipped = 1;
          job.rec_skipped = 1;
        end
        try_complete(job);
        return;
      end

      // Level and reconstruction streams skip jobs that send no tiles
      forever begin
        if (ptr[k] >= jobs.size()) begin
          dtq_tb_log::error($sformatf(
                            "%s beat for tag %0d with no job outstanding", kind.name(), tid));
          return;
        end
        job = jobs[ptr[k]];
        if (expects_tiles(job) && !(job.cancel_sent && tid != job.desc.tag)) break;
        if (kind == StreamLevel) job.lvl_skipped = 1;
        else job.rec_skipped = 1;
        ptr[k]++;
        try_complete(job);
      end
      if (tid != job.desc.tag)
        dtq_tb_log::error($sformatf("%s beat TID %0d, expected %s", kind.name(), tid, job.name()));
      if (cycle > job.last_cycle) job.last_cycle = cycle;
      if (kind == StreamLevel) begin
        if (job.lvl_beats == 0) job.first_lvl_cycle = cycle;
        if (job.lvl_beats == job.tiles - 1) job.last_lvl_cycle = cycle;
        job.store_tile(job.got_level, job.lvl_beats, data);
        check_last(kind, job, job.lvl_beats, last);
        job.lvl_beats++;
        if (job.lvl_beats == job.tiles) ptr[k]++;
      end else begin
        job.store_tile(job.got_recon, job.rec_beats, data);
        check_last(kind, job, job.rec_beats, last);
        job.rec_beats++;
        if (job.rec_beats == job.tiles) ptr[k]++;
      end
      try_complete(job);
    endfunction

    function void check_last(dtq_tb_stream_e kind, dtq_tb_job job, int beat, logic last);
      if (last !== (beat == job.tiles - 1))
        dtq_tb_log::error(
            $sformatf(
            "%s TLAST %b on beat %0d of %0d, %s", kind.name(), last, beat, job.tiles, job.name()));
    endfunction

    // A job is checked once it has every beat and has been bound, because a
    // slice start still waiting for its set has no expectation yet
    function void try_complete(dtq_tb_job job);
      bit lvl_done = job.lvl_skipped || job.lvl_beats == job.tiles;
      bit rec_done = job.rec_skipped || job.rec_beats == job.tiles;
      if (job.completed || !job.met_done || !lvl_done || !rec_done) return;
      if (!job.bound) begin
        if (early_completions == 0)
          dtq_tb_log::error(
              $sformatf(
              "metric beat while the slice start should still wait for its set, %s", job.name()));
        early_completions++;
        return;
      end
      job.completed = 1;
      completed++;
      check_job(job);
      if (dump_fd != 0) dump(job);
      prune();
    endfunction

    // Drop the completed jobs that every stream has passed
    function void prune();
      while (jobs.size() > 0 && jobs[0].completed && ptr[0] > 0 && ptr[1] > 0 && ptr[2] > 0) begin
        void'(jobs.pop_front());
        foreach (ptr[k]) ptr[k]--;
      end
    endfunction

    // Quality record of a completed job: descriptor, input, emitted levels, metric
    function void dump(dtq_tb_job job);
      dtq_metric_t got = unpack_metric(job.got_metric);
      $fwrite(dump_fd, "job %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", int'(job.desc.tag),
              int'(job.desc.table_set), int'(job.desc.log2w), int'(job.desc.log2h),
              int'(job.desc.comp), int'(job.desc.qp), int'(job.desc.intra), int'(job.desc.ts),
              int'(job.desc.scaling_id), int'(job.desc.method), job.block_seed);
      if (job.is_joint())
        $fwrite(
            dump_fd,
            "joint %0d %0d %0d\n",
            int'(job.desc.joint),
            int'(job.desc.csign),
            int'(got.sat)
        );
      $fwrite(dump_fd, "coef");
      for (int i = 0; i < job.count; i++) $fwrite(dump_fd, " %0d", job.coef[i]);
      if (job.is_joint()) begin
        $fwrite(dump_fd, "\ncr");
        for (int i = 0; i < job.count; i++) $fwrite(dump_fd, " %0d", job.coef_cr[i]);
      end
      $fwrite(dump_fd, "\nlevel");
      for (int i = 0; i < job.count; i++) $fwrite(dump_fd, " %0d", job.got_level[i]);
      $fwrite(dump_fd, "\nmetric %0d %0d %0d %0d\n", got.status, got.distortion, got.rate,
              got.cost);
    endfunction

    // Metric fields
    static function dtq_metric_t unpack_metric(logic [AxisW-1:0] data);
      return dtq_metric_t'(data);
    endfunction

    function void check_job(dtq_tb_job job);
      dtq_metric_t             got = unpack_metric(job.got_metric);
      logic        [AxisW-1:0] exp_beat;
      bit                      honoured;
      for (int i = 0; i < MetricWords; i++) exp_beat[32*i+:32] = job.exp_metric[i];

      // Cancel outcome: honoured only before the first TVALID of the job
      honoured = job.cancel_sent &&
          (job.first_valid_cycle < 0 || job.cancel_cycle < job.first_valid_cycle);
      if (job.cancel_sent) begin
        if (honoured && (job.exp_status == StatusOk ||
                         (job.cancel_may_win && got.status == StatusCancelled))) begin
          cancels_honoured++;
          if (got.status != StatusCancelled)
            dtq_tb_log::error($sformatf(
                              "cancel at cycle %0d before first TVALID (%0d) not honoured, status %0d, %s",
                              job.cancel_cycle,
                              job.first_valid_cycle,
                              got.status,
                              job.name()
                              ));
          if (job.lvl_beats != 0 || job.rec_beats != 0)
            dtq_tb_log::error($sformatf(
                              "cancelled job sent %0d level and %0d recon beats, %s",
                              job.lvl_beats,
                              job.rec_beats,
                              job.name()
                              ));
          if (got.distortion != 0 || got.rate != 0 || got.cost != 0 || got.nonzero != 0 ||
              got.tag != job.desc.tag)
            dtq_tb_log::error($sformatf("cancelled job metric not zero, %s", job.name()));
          return;
        end
        if (job.exp_status == StatusOk) cancels_lost++;
        if (got.status == StatusCancelled) begin
          dtq_tb_log::error($sformatf(
                            "cancel at cycle %0d (first TVALID %0d, status %0d) was honoured, %s",
                            job.cancel_cycle,
                            job.first_valid_cycle,
                            job.exp_status,
                            job.name()
                            ));
          return;
        end
      end

      if (!job.model_run) begin
        dtq_tb_log::error($sformatf("no reference model linked, %s not compared", job.name()));
        return;
      end

      // Error jobs: metric only
      if (job.exp_status != StatusOk) begin
        if (job.lvl_beats != 0 || job.rec_beats != 0)
          dtq_tb_log::error($sformatf(
                            "error job (status %0d) sent tiles, %s", job.exp_status, job.name()));
        if (got.status != job.exp_status)
          dtq_tb_log::error(
              $sformatf("status %0d, expected %0d, %s", got.status, job.exp_status, job.name()));
        else if (got.joint != 0 || got.sat != 0)
          dtq_tb_log::error(
              $sformatf("error metric with joint %0d sat %0d, %s", got.joint, got.sat, job.name()));
        else if (job.got_metric !== exp_beat)
          dtq_tb_log::error(
              $sformatf(
              "error metric beat %h, expected %h, %s", job.got_metric, exp_beat, job.name()));
        compared++;
        return;
      end

      // Levels and reconstruction against the model
      compared++;
      coefs_done += job.count;
      compare_array("level", job, job.got_level, job.exp_level);
      compare_array("recon", job, job.got_recon, job.exp_recon);
      if (job.got_metric !== exp_beat) begin
        dtq_metric_t exp = unpack_metric(exp_beat);
        dtq_tb_log::error($sformatf(
                          "metric %s: status %0d/%0d D %0d/%0d R %0d/%0d J %0d/%0d nz %0d/%0d last (%0d,%0d)/(%0d,%0d)",
                          job.name(),
                          got.status,
                          exp.status,
                          got.distortion,
                          exp.distortion,
                          got.rate,
                          exp.rate,
                          got.cost,
                          exp.cost,
                          got.nonzero,
                          exp.nonzero,
                          got.last_x,
                          got.last_y,
                          exp.last_x,
                          exp.last_y
                          ));
      end

      // Joint mode and saturation flag against the testbench's own block
      if (got.joint != job.desc.joint || got.sat != (job.is_joint() && job.joint_sat))
        dtq_tb_log::error($sformatf(
                          "metric joint %0d sat %0d, expected joint %0d sat %0d, %s",
                          got.joint,
                          got.sat,
                          job.desc.joint,
                          job.is_joint() && job.joint_sat,
                          job.name()
                          ));
      if (job.is_joint() && got.sat) joint_saturated++;

      check_decoder(job);
      check_cost(job, got);
      check_parity(job);
    endfunction

    function void compare_array(string what, dtq_tb_job job, ref dtq_tb_block_t got,
                                ref dtq_tb_block_t exp);
      int bad = 0;
      for (int i = 0; i < job.count; i++) begin
        if (got[i] != exp[i]) begin
          shortint input_value = job.is_joint() ? job.joint_coef[i] : job.coef[i];
          if (bad == 0)
            dtq_tb_log::error($sformatf(
                              "%s mismatch at (%0d,%0d): %0d, model %0d, coefficient %0d, %s",
                              what,
                              i % job.width,
                              i / job.width,
                              got[i],
                              exp[i],
                              input_value,
                              job.name()
                              ));
          else if (bad < 4)
            $display(
                "NOTE: %s also differs at (%0d,%0d): %0d, model %0d, coefficient %0d",
                what,
                i % job.width,
                i / job.width,
                got[i],
                exp[i],
                input_value
            );
          bad++;
        end
      end
      if (bad > 1) dtq_tb_log::note($sformatf("%0d %s mismatches in %s", bad, what, job.name()));
    endfunction

    // Invariant: an independent decoder reproduces the reconstruction
    function void check_decoder(dtq_tb_job job);
      dtq_tb_tables  t = job.tables;
      dtq_tb_block_t recon;
      if (t == null || !(t.flat_lists || job.desc.ts || job.desc.scaling_id == ScalingFlat)) begin
        decoder_skipped++;
        return;
      end
      dtq_tb_decoder::decode(t, job, job.got_level, recon);
      decoder_checked++;
      for (int i = 0; i < job.count; i++) begin
        if (recon[i] != job.got_recon[i]) begin
          dtq_tb_log::error($sformatf(
                            "decoder check: recon %0d at (%0d,%0d), level %0d decodes to %0d, %s",
                            job.got_recon[i],
                            i % job.width,
                            i / job.width,
                            job.got_level[i],
                            recon[i],
                            job.name()
                            ));
          break;
        end
      end
    endfunction

    // D of a joint job with status OK against the two components' error of
    // its emitted reconstruction, worked from its Cb and Cr input: equal on a
    // block whose metric has sat clear, at most that on a block with sat set.
    // Returns the specification's D, which J is built on.
    function longint check_joint_distortion(dtq_tb_job job, dtq_metric_t got);
      longint error;
      longint formula;
      longint e;
      longint p;
      longint q;
      longint orth;
      bit     sat;
      string  terms;
      dtq_tb_joint::distortion(job, job.got_recon, error, formula, sat, e, p, q, orth);
      terms = $sformatf("E %0d P %0d Q %0d orth %0d", e, p, q, orth);
      joint_d_checked++;
      job.joint_d_checked  = 1;
      job.joint_d_expected = formula;
      if (!sat && formula != error)
        dtq_tb_log::error($sformatf(
                          "testbench: %s give D %0d and the two components' error is %0d on a block without saturation, %s",
                          terms,
                          formula,
                          error,
                          job.name()
                          ));
      if (got.sat != sat)
        dtq_tb_log::error(
            $sformatf("metric sat %0d, the block's own saturation %0d, %s", got.sat, sat, job.name()
            ));
      if (got.sat && job.desc.joint == JointMode2)
        dtq_tb_log::error($sformatf("metric sat set on a mode 2 job, %s", job.name()));
      if (got.sat) begin
        joint_d_sat++;
        if (got.distortion > DistW'(error) || got.distortion != DistW'(formula)) begin
          joint_d_wrong++;
          dtq_tb_log::error($sformatf(
                            "joint D %0d with sat, expected %0d from %s, at most the two components' error %0d, %s",
                            got.distortion,
                            formula,
                            terms,
                            error,
                            job.name()
                            ));
        end
      end else if (got.distortion != DistW'(error)) begin
        joint_d_wrong++;
        dtq_tb_log::error($sformatf(
                          "joint D %0d, expected the two components' error %0d (%s give %0d), %s",
                          got.distortion,
                          error,
                          terms,
                          formula,
                          job.name()
                          ));
      end
      return formula;
    endfunction

    // Invariant: J = D + lambda * R from the emitted levels (R and lambda from
    // the model). D of an ordinary job is the error of its coefficients, and
    // D of a joint job is checked against the two components' error.
    function void check_cost(dtq_tb_job job, dtq_metric_t got);
      logic            [127:0] distortion = 0;
      logic            [127:0] product;
      logic            [127:0] cost;
      int unsigned             rate;
      longint unsigned         lambda;
      int                      nonzero = 0;
      int                      last = -1;
      int                      order          [$];
      for (int i = 0; i < job.count; i++) begin
        longint diff = longint'(job.coef[i]) - longint'(job.got_recon[i]);
        if (!job.is_joint()) distortion += 128'(diff * diff);
        if (job.got_level[i] != 0) nonzero++;
      end
      if (job.is_joint()) begin
        if (got.status == StatusOk) distortion = 128'(check_joint_distortion(job, got));
      end else if (got.distortion != distortion[DistW-1:0]) begin
        dtq_tb_log::error(
            $sformatf(
            "cost check: D %0d, recomputed %0d, %s", got.distortion, distortion, job.name()));
      end
      if (got.nonzero != nonzero)
        dtq_tb_log::error(
            $sformatf("cost check: nonzero %0d, counted %0d, %s", got.nonzero, nonzero, job.name()
            ));
      if (got.any_nonzero != (nonzero != 0))
        dtq_tb_log::error(
            $sformatf("any_nonzero %0d with %0d nonzero, %s", got.any_nonzero, nonzero, job.name()
            ));
      scan_order(job.width, job.height, order);
      foreach (order[k]) if (job.got_level[order[k]] != 0) last = order[k];
      if (last < 0) last = 0;
      if (got.last_x != last % job.width || got.last_y != last / job.width)
        dtq_tb_log::error($sformatf(
                          "last position (%0d,%0d), levels give (%0d,%0d), %s",
                          got.last_x,
                          got.last_y,
                          last % job.width,
                          last / job.width,
                          job.name()
                          ));
      if (!use_image(
              int'(job.desc.table_set), job.tables
          ) || !dtq_tb_model::rate(
              job, int'(job.desc.table_set), job.got_level, rate
          )) begin
        dtq_tb_log::error($sformatf("cost check: model rate unavailable, %s", job.name()));
        return;
      end
      lambda  = dtq_tb_model::lambda(job, int'(job.desc.table_set));
      product = 128'(lambda) * 128'(rate);
      cost    = (distortion << JFracW) + (product >> LambdaFracW);
      cost_checked++;
      if (got.rate != rate)
        dtq_tb_log::error(
            $sformatf(
            "cost check: R %0d, model rate of emitted levels %0d, %s", got.rate, rate, job.name()));
      if (got.cost != cost[JW-1:0])
        dtq_tb_log::error(
            $sformatf(
            "cost check: J %0d, D + lambda*R gives %0d, %s", got.cost, cost[JW-1:0], job.name()));
    endfunction

    // Invariant: sign-hiding parity in every CG with first and last nonzero more than 3 apart
    function void check_parity(dtq_tb_job job);
      int order[$];
      if (job.desc.method != MethodSdh || job.desc.ts) return;
      scan_order(job.width, job.height, order);
      for (int cg = 0; cg < job.tiles; cg++) begin
        int first = -1;
        int last = -1;
        int sum = 0;
        for (int p = 0; p < 16; p++) begin
          int q = job.got_level[order[16*cg+p]];
          if (q != 0) begin
            if (first < 0) first = p;
            last = p;
            sum += (q < 0) ? -q : q;
          end
        end
        if (first >= 0 && last - first > 3) begin
          bit negative = job.got_level[order[16*cg+first]] < 0;
          parity_checked++;
          if (negative != sum[0])
            dtq_tb_log::error($sformatf(
                              "parity: CG %0d scan %0d..%0d sum %0d, first level %0d, %s",
                              cg,
                              first,
                              last,
                              sum,
                              job.got_level[order[16*cg+first]],
                              job.name()
                              ));
        end
      end
    endfunction

    function void report();
      int lost = 0;
      foreach (jobs[i]) begin
        if (!jobs[i].completed) begin
          lost++;
          if (lost <= 8)
            dtq_tb_log::error($sformatf(
                              "job never completed (lvl %0d rec %0d met %0d of %0d tiles), %s",
                              jobs[i].lvl_beats,
                              jobs[i].rec_beats,
                              jobs[i].met_done,
                              jobs[i].tiles,
                              jobs[i].name()
                              ));
        end
      end
      $display(
          "SCOREBOARD: %0d jobs, %0d completed, %0d dropped by resets, %0d compared, decoder %0d checked %0d skipped, cost %0d, parity CGs %0d, cancels %0d honoured %0d lost",
          accepted_jobs, completed, flushed, compared, decoder_checked, decoder_skipped,
          cost_checked, parity_checked, cancels_honoured, cancels_lost);
      if (joint_jobs > 0)
        $display(
            "SCOREBOARD: %0d joint jobs bound OK, %0d saturated, %0d joint blocks differing from the definition, joint D checked against the two components' error on %0d jobs (%0d with sat), %0d of them wrong",
            joint_jobs,
            joint_saturated,
            joint_mismatches,
            joint_d_checked,
            joint_d_sat,
            joint_d_wrong
        );
    endfunction
  endclass


  // ===========================================================================
  // Lane probes
  // ===========================================================================
  // Follows the records entering each lane's candidate generator and the
  // blocks handed to its traceback. A block has finished once its last
  // position has entered the loop, and waits until its traceback hand-off.
  typedef enum int {
    TurnPosition,
    TurnSetup,
    TurnWaiting,
    TurnFinished,
    TurnEmpty,
    TurnCauses
  } dtq_tb_turn_e;

  typedef enum int {
    IdleEntriesHeld,
    IdleBlockIn,
    IdleInputWindowFull,
    IdleInput,
    IdleWindowFull,
    IdleDescStalled,
    IdleSourceEmpty,
    IdleSourceBusy,
    IdleCauses
  } dtq_tb_idle_e;

  // One cycle of a watched lane slot: its issue turn or a record it issued
  typedef struct {
    longint     cycle;
    bit         turn;
    bit         issued;
    bit         setup;
    bit         blk_first;
    bit         blk_last;
    int         job;
    logic [1:0] busy;
    longint     left;
  } dtq_tb_turn_t;

  class dtq_tb_probe;
    virtual dtq_tb_if       vif;
    dtq_tb_scoreboard       sb;
    bit                     blk_first_seen                                          = 0;
    bit                     setup_seen                                              = 0;
    longint                 records                                                 = 0;
    longint                 handoffs                                                = 0;
    int                     unknown_ids                                             = 0;

    // Blocks of each lane slot in the order of their first position
    dtq_tb_job              started           [NumLanes] [  NumSlots] [         $];

    // Blocks past their last position and not yet handed to the traceback
    dtq_tb_job              finished          [NumLanes] [  NumSlots] [         $];

    // Cycles in which two or more finished blocks of a slot waited together
    longint                 wait_cycles       [NumLanes] [  NumSlots];
    longint                 wait_first        [NumLanes] [  NumSlots];
    int                     wait_most         [NumLanes] [  NumSlots];
    string                  wait_text         [NumLanes] [  NumSlots];

    // Job window as the ports see it: descriptors accepted, blocks input and
    // metric beats completed. A dispatch is a block entry turning busy. The
    // cycles of all dispatches are logged in order, and the cycle of the last
    // one of each entry is kept for the job whose records follow.
    longint                 jobs_accepted                                           = 0;
    longint                 jobs_input                                              = 0;
    longint                 jobs_completed                                          = 0;
    longint                 jobs_dispatched                                         = 0;
    longint                 dispatch_log      [       $];
    logic             [1:0] busy_q            [NumLanes] [  NumSlots];
    longint                 dispatch_at       [NumLanes] [  NumSlots] [         2];

    // Turns and records of one watched slot, and the runs of cycles in which
    // some other slot of the design had a free block entry
    int                     watch_lane                                              = -1;
    int                     watch_slot                                              = -1;
    dtq_tb_turn_t           watch_log         [       $];
    longint                 open_first        [       $];
    longint                 open_last         [       $];

    // Issue turns of each slot by cause, counted while breakdown_on is set.
    // The slot of a lane whose turn a cycle is follows from the parity of
    // the cycle, fixed by the first record the lane issues.
    bit                     breakdown_on                                            = 0;
    int                     turn_phase        [NumLanes];
    longint                 phase_misses                                            = 0;
    longint                 turns             [NumLanes] [  NumSlots] [TurnCauses];
    longint                 idle_cause        [       2] [IdleCauses];
    longint                 window_cycles                                           = 0;
    longint                 window_sum                                              = 0;
    longint                 window_full_cycles                                      = 0;
    longint                 window_most                                             = 0;

    function new(virtual dtq_tb_if v, dtq_tb_scoreboard s);
      vif = v;
      sb  = s;
      flush();
    endfunction

    function void flush();
      for (int l = 0; l < NumLanes; l++) begin
        for (int s = 0; s < NumSlots; s++) begin
          started[l][s]        = {};
          finished[l][s]       = {};
          wait_cycles[l][s]    = 0;
          wait_first[l][s]     = -1;
          wait_most[l][s]      = 0;
          wait_text[l][s]      = "";
          busy_q[l][s]         = 2'b00;
          dispatch_at[l][s][0] = -1;
          dispatch_at[l][s][1] = -1;
        end
      end
      jobs_accepted      = 0;
      jobs_input         = 0;
      jobs_completed     = 0;
      jobs_dispatched    = 0;
      dispatch_log       = {};
      breakdown_on       = 0;
      phase_misses       = 0;
      window_cycles      = 0;
      window_sum         = 0;
      window_full_cycles = 0;
      window_most        = 0;
      watch_log          = {};
      open_first         = {};
      open_last          = {};
      foreach (turn_phase[l]) turn_phase[l] = -1;
      foreach (turns[l, s, c]) turns[l][s][c] = 0;
      foreach (idle_cause[k, c]) idle_cause[k][c] = 0;
    endfunction

    // Sampled after the drivers of the falling edge, so each value is the
    // one the next rising edge takes
    task run();
      forever begin
        @(negedge vif.clk);
        #2;
        if (vif.rst_n === 1'b1) sample (longint'(vif.cycle));
      end
    endtask

    function void sample (longint cycle);
      for (int l = 0; l < NumLanes; l++)
      for (int s = 0; s < NumSlots; s++) begin
        for (int p = 0; p < 2; p++)
        if (vif.lane_busy[l][s][p] === 1'b1 && busy_q[l][s][p] !== 1'b1) begin
          dispatch_at[l][s][p] = cycle;
          dispatch_log.push_back(cycle);
          jobs_dispatched++;
        end
        busy_q[l][s] = vif.lane_busy[l][s];
      end
      if (watch_lane >= 0) watch(cycle);
      if (breakdown_on) count_turns(cycle);
      if (vif.desc_valid === 1'b1 && vif.desc_ready === 1'b1) jobs_accepted++;
      if (vif.coef_tvalid === 1'b1 && vif.coef_tready === 1'b1 && vif.coef_tlast === 1'b1)
        jobs_input++;
      if (vif.met_tvalid === 1'b1 && vif.met_tready === 1'b1 && vif.met_tlast === 1'b1)
        jobs_completed++;
      for (int l = 0; l < NumLanes; l++) begin
        if (vif.lane_issue[l] === 1'b1) record(l, vif.lane_cg_in[l], cycle);
        if (vif.lane_tb_valid[l] === 1'b1 && vif.lane_tb_ready[l] === 1'b1)
          handoff(l, int'(vif.lane_tb_job[l].job), cycle);
      end
      for (int l = 0; l < NumLanes; l++) begin
        for (int s = 0; s < NumSlots; s++) begin
          int    n = 0;
          string text = "";
          foreach (finished[l][s][i]) begin
            dtq_tb_job job = finished[l][s][i];
            if (job.completed || job.cancel_sent) continue;
            n++;
            text = {
              text, $sformatf(" tag %0d (last position at %0d)", job.desc.tag, job.last_pos_cycle)
            };
          end
          if (n >= 2) begin
            wait_cycles[l][s]++;
            if (wait_first[l][s] < 0) begin
              wait_first[l][s] = cycle;
              wait_text[l][s]  = text;
            end
          end
          if (n > wait_most[l][s]) wait_most[l][s] = n;
        end
      end
    endfunction

    function void record(int lane, dtq_cand_in_t rec, longint cycle);
      dtq_tb_job job = sb.job_of_id(int'(rec.job));
      int        slot = int'(rec.slot);
      records++;
      if (turn_phase[lane] < 0) turn_phase[lane] = int'((longint'(slot) + cycle) % 2);
      if (job == null) begin
        unknown_ids++;
        return;
      end
      if (job.first_setup_cycle < 0 && job.first_pos_cycle < 0)
        job.dispatch_cycle = dispatch_at[lane][slot][int'(rec.parity)];
      if (rec.setup) begin
        setup_seen = 1;
        if (job.first_setup_cycle < 0) job.first_setup_cycle = cycle;
        return;
      end
      if (job.first_pos_cycle < 0) begin
        job.first_pos_cycle = cycle;
        job.lane            = lane;
        job.slot            = slot;
        job.parity          = int'(rec.parity);
        started[lane][slot].push_back(job);
      end
      job.positions++;
      if (rec.blk_first) begin
        blk_first_seen = 1;
        if (job.blk_first_cycle < 0) job.blk_first_cycle = cycle;
      end
      if (rec.blk_last && job.last_pos_cycle < 0) begin
        job.last_pos_cycle = cycle;
        finished[lane][slot].push_back(job);
      end
    endfunction

    function void handoff(int lane, int id, longint cycle);
      dtq_tb_job job = sb.job_of_id(id);
      handoffs++;
      if (job == null) begin
        unknown_ids++;
        return;
      end
      if (job.tb_push_cycle < 0) job.tb_push_cycle = cycle;
      for (int s = 0; s < NumSlots; s++)
      foreach (finished[lane][s][i])
      if (finished[lane][s][i] == job) begin
        finished[lane][s].delete(i);
        break;
      end
    endfunction

    // One issue turn per lane in every cycle, given to the slot whose turn it
    // is. A turn with nothing to issue is charged to the first upstream cause
    // that holds in that cycle, in the order of dtq_tb_idle_e.
    function void count_turns(longint cycle);
      longint in_window = jobs_accepted - jobs_completed;
      window_cycles++;
      window_sum += in_window;
      if (in_window >= NumJobs) window_full_cycles++;
      if (in_window > window_most) window_most = in_window;
      for (int l = 0; l < NumLanes; l++) begin
        int           s;
        dtq_tb_turn_e cause;
        if (turn_phase[l] < 0) continue;
        s = int'((cycle + longint'(turn_phase[l])) % 2);
        if (vif.lane_issue[l] === 1'b1 && int'(vif.lane_cg_in[l].slot) != s) phase_misses++;
        if (vif.lane_issue[l] === 1'b1 && int'(vif.lane_cg_in[l].slot) == s)
          cause = vif.lane_cg_in[l].setup ? TurnSetup : TurnPosition;
        else if (vif.lane_busy[l][s] == 2'b00) cause = TurnEmpty;
        else if (vif.lane_left[l][s] != '0) cause = TurnWaiting;
        else cause = TurnFinished;
        turns[l][s][cause]++;
        if (cause == TurnEmpty || cause == TurnFinished)
          idle_cause[cause==TurnFinished][idle_upstream(in_window, vif.lane_busy[l][s])]++;
      end
    endfunction

    // Nearest cause first: a job the dispatcher holds would fill the slot
    // before a descriptor still outside the window could
    function dtq_tb_idle_e idle_upstream(longint in_window, logic [1:0] busy);
      longint blocks_in = jobs_input < jobs_accepted ? jobs_input : jobs_accepted;
      if (busy == 2'b11) return IdleEntriesHeld;
      if (blocks_in > jobs_dispatched) return IdleBlockIn;
      if (jobs_accepted > jobs_dispatched)
        return in_window >= NumJobs ? IdleInputWindowFull : IdleInput;
      if (in_window >= NumJobs) return IdleWindowFull;
      if (vif.desc_valid === 1'b1 && vif.desc_ready !== 1'b1) return IdleDescStalled;
      if (vif.desc_valid !== 1'b1 && vif.coef_tvalid !== 1'b1) return IdleSourceEmpty;
      return IdleSourceBusy;
    endfunction

    // Log the watched slot's turns and records
    function void watch(longint cycle);
      int           l = watch_lane;
      int           s = watch_slot;
      dtq_tb_turn_t t;
      t.cycle     = cycle;
      t.turn      = turn_phase[l] >= 0 && int'((cycle + longint'(turn_phase[l])) % 2) == s;
      t.issued    = vif.lane_issue[l] === 1'b1 && int'(vif.lane_cg_in[l].slot) == s;
      t.setup     = t.issued && vif.lane_cg_in[l].setup;
      t.blk_first = t.issued && vif.lane_cg_in[l].blk_first;
      t.blk_last  = t.issued && vif.lane_cg_in[l].blk_last;
      t.job       = t.issued ? int'(vif.lane_cg_in[l].job) : -1;
      t.busy      = vif.lane_busy[l][s];
      t.left      = longint'(vif.lane_left[l][s]);
      if (t.turn || t.issued) watch_log.push_back(t);
      for (int ol = 0; ol < NumLanes; ol++)
      for (int os = 0; os < NumSlots; os++)
      if ((ol != l || os != s) && vif.lane_busy[ol][os] !== 2'b11) begin
        if (open_last.size() > 0 && open_last[$] == cycle - 1) open_last[$] = cycle;
        else begin
          open_first.push_back(cycle);
          open_last.push_back(cycle);
        end
        return;
      end
    endfunction

    // Every other slot held two blocks in each cycle from a to b
    function bit others_full(longint a, longint b);
      foreach (open_first[i]) if (open_first[i] <= b && open_last[i] >= a) return 0;
      return 1;
    endfunction

    // First position of a block: the record with blk_first where the design
    // marks it, else the first position record of the job id
    function longint first_position(dtq_tb_job job);
      if (blk_first_seen && job.blk_first_cycle >= 0) return job.blk_first_cycle;
      return job.first_pos_cycle;
    endfunction

    // First block of a slot whose first position is at or after a cycle
    function dtq_tb_job start_after(int lane, int slot, longint cycle);
      foreach (started[lane][slot][i])
      if (first_position(started[lane][slot][i]) >= cycle) return started[lane][slot][i];
      return null;
    endfunction

    // Blocks of a lane slot that have entered the loop and not passed their last position
    function int running(int lane, int slot, output dtq_tb_job job);
      int n = 0;
      job = null;
      foreach (started[lane][slot][i])
      if (started[lane][slot][i].last_pos_cycle < 0) begin
        n++;
        job = started[lane][slot][i];
      end
      return n;
    endfunction

    function string first_rule();
      if (blk_first_seen) return "a block's first position is its record with blk_first";
      return "blk_first never rose, so a block's first position is the first position record of its job id";
    endfunction
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================
  class dtq_tb_env;
    virtual dtq_tb_if vif;
    dtq_tb_scoreboard sb;
    dtq_tb_source     src;
    dtq_tb_issuer     issuer;
    dtq_tb_sink       sinks     [3];
    dtq_tb_apb        apb;
    dtq_tb_axi_mem    axi;
    dtq_tb_probe      probe;
    int               next_tag       = 0;
    longint           image_base     = 64'h10_0000;

    function new(virtual dtq_tb_if v);
      vif      = v;
      sb       = new();
      src      = new(v);
      issuer   = new(v, sb, src);
      apb      = new(v);
      axi      = new(v);
      probe    = new(v, sb);
      sinks[0] = new(v, sb, StreamLevel);
      sinks[1] = new(v, sb, StreamRecon);
      sinks[2] = new(v, sb, StreamMetric);
    endfunction

    task start();
      fork
        src.run();
        issuer.run();
        sinks[0].run();
        sinks[1].run();
        sinks[2].run();
        axi.run();
        probe.run();
      join_none
    endtask

    function void set_ready(dtq_tb_ready_e mode, int percent = 50);
      foreach (sinks[i]) begin
        sinks[i].ready.mode    = mode;
        sinks[i].ready.percent = percent;
      end
    endfunction

    // Reset for a number of cycles; the source may finish its block meanwhile
    task reset(int cycles = 5, bit source_continues = 0);
      @(negedge vif.clk);
      vif.rst_n = 0;
      issuer.flush();
      src.flush();
      if (!source_continues) src.abort_req = 1;
      sb.flush();
      probe.flush();
      apb.jobs_error_cleared = 0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1;
    endtask

    function logic [TagW-1:0] new_tag();
      logic [TagW-1:0] tag = TagW'(next_tag);
      next_tag = (next_tag + 1) % 256;
      return tag;
    endfunction

    // Write an image into memory and issue its LOAD. The scoreboard decides
    // from the register interface whether the LOAD is accepted or refused.
    task load_start(dtq_tb_tables t, int set_id, output bit accepted, input longint base = -1);
      if (base < 0) base = image_base + longint'(set_id) * 64'h1_0000;
      axi.write_image(base, t.words);
      t.set_id        = set_id;
      sb.sets[set_id] = t;
      apb.write(RegIrqStatus, 32'h1F);
      apb.write(RegLoadAddrLo, base[31:0]);
      apb.write(RegLoadAddrHi, {24'd0, base[39:32]});
      apb.write(RegLoadLength, 32'(t.words.size() * 4));
      apb.write(RegLoadCmd, 32'h8000_0000 | 32'(set_id));
      accepted = sb.load_accept(set_id, t);
    endtask

    // Wait for LOAD_DONE or LOAD_ERROR and return LOAD_RESULT. A waiting slice
    // start binds in the scoreboard only now, when the LOAD has succeeded.
    task load_wait(output int result, input int limit = 20000);
      logic         [31:0] value;
      longint              started = longint'(vif.cycle);
      dtq_tb_tables        t = sb.load_tables;
      int                  set_id = sb.load_bank >= 0 ? sb.bank_set[sb.load_bank] : -1;
      result = -1;
      forever begin
        apb.read(RegIrqRaw, value);
        if (value[0] || value[1]) break;
        repeat (2) @(negedge vif.clk);
        if (apb.timeouts > 0 || longint'(vif.cycle) - started > limit) begin
          dtq_tb_log::error($sformatf("LOAD of set %0d did not finish in %0d cycles", set_id, limit
                            ));
          sb.load_finish(result);
          return;
        end
      end
      apb.read(RegStatus, value);
      result = int'(value[22:20]);
      sb.load_finish(result);

      // The model must agree on the image: OK registers it, MALFORMED must be refused
      if (t != null && result == LoadOk) void'(sb.use_image(set_id, t));
      if (t != null && result == LoadMalformed) begin
        sb.model_image[set_id] = null;
        if (dtq_tb_model::set_image(set_id, t.words) == 0)
          dtq_tb_log::error($sformatf("model accepted the malformed image of set %0d", set_id));
      end
    endtask

    task load(dtq_tb_tables t, int set_id, output int result, input int limit = 20000,
              input longint base = -1);
      bit accepted;
      load_start(t, set_id, accepted, base);
      if (!accepted) begin
        dtq_tb_log::error($sformatf(
                          "LOAD of set %0d issued while another LOAD is in progress", set_id));
        result = -1;
        return;
      end
      load_wait(result, limit);
    endtask

    task wait_idle(int limit = 200000);
      int waited = 0;
      while (sb.outstanding() > 0 || issuer.pending > 0 || src.busy) begin
        @(negedge vif.clk);
        waited++;
        if (waited > limit) begin
          dtq_tb_log::error($sformatf(
                            "%0d jobs outstanding and %0d descriptors not accepted after %0d cycles",
                            sb.outstanding(),
                            issuer.pending,
                            limit
                            ));
          return;
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Job and coefficient generation
  // ===========================================================================
  // Out of line, as in the top level; fill_coefs calls the generator class
  // verilator lint_off IMPURE
  function automatic dtq_desc_t make_desc(
      logic [TagW-1:0] tag, int log2w, int log2h, int comp, int qp, bit intra, bit ts,
      int scaling_id, int method, bit slice_start, int set_id, int joint = 0, bit csign = 0);
    /*verilator no_inline_task*/
    dtq_desc_t d;
    d.tag         = tag;
    d.log2w       = 3'(log2w);
    d.log2h       = 3'(log2h);
    d.comp        = 2'(comp);
    d.qp          = 7'(qp);
    d.intra       = intra;
    d.ts          = ts;
    d.scaling_id  = 5'(scaling_id);
    d.method      = 3'(method);
    d.slice_start = slice_start;
    d.table_set   = 4'(set_id);
    d.joint       = 2'(joint);
    d.csign       = csign;
    return d;
  endfunction

  // Rough scalar step of a job in coefficient units, for sizing test data
  function automatic real step_of(dtq_desc_t d, int bit_depth);
    /*verilator no_inline_task*/
    int qp = int'(d.qp) + 6 * (bit_depth - 8);
    int sum = int'(d.log2w) + int'(d.log2h);
    int gamma = (!d.ts && sum[0]) ? 1 : 0;
    int shift = d.ts ? 10 : bit_depth + gamma + sum / 2 - 5;
    if (qp < 0) qp = 0;
    return 16.0 * LevScale[gamma][qp%6] * (2.0 ** (qp / 6)) / (2.0 ** shift);
  endfunction

  function automatic shortint clamp16(real value);
    /*verilator no_inline_task*/
    if (value > 32767.0) return 16'sd32767;
    if (value < -32768.0) return -16'sd32768;
    return shortint'($rtoi(value));
  endfunction

  // Draw from a block's own stream, or from the test's stream when it has none
  function automatic int unsigned draw(dtq_tb_rng rng, int unsigned high);
    /*verilator no_inline_task*/
    if (rng == null) return $urandom_range(high);
    return rng.range(high);
  endfunction

  // A joint job draws its Cb region, then its Cr region, by the same profile
  function automatic void fill_coefs(dtq_tb_job job, dtq_tb_profile_e profile, int bit_depth,
                                     dtq_tb_rng rng = null);
    /*verilator no_inline_task*/
    fill_region(job, job.coef, profile, bit_depth, rng);
    if (job.is_joint()) fill_region(job, job.coef_cr, profile, bit_depth, rng);
  endfunction

  function automatic void fill_region(dtq_tb_job job, ref dtq_tb_block_t values,
                                      input dtq_tb_profile_e profile, input int bit_depth,
                                      input dtq_tb_rng rng);
    /*verilator no_inline_task*/
    real step = step_of(job.desc, bit_depth);
    int  order                               [$];
    scan_order(job.width, job.height, order);
    for (int k = 0; k < job.count; k++) begin
      int  index = order[k];
      real decay = 1.0 - 0.8 * real'(k) / real'(job.count);
      real magnitude;
      bit  negative = draw(rng, 1);
      case (profile)
        ProfileDense: magnitude = step * (0.6 + real'(draw(rng, 400)) / 100.0 * decay);
        ProfileRandom:
        magnitude = (draw(rng, 99) < 40) ? 0.0 :
            step * real'(draw(rng, 300)) / 100.0 * decay * decay;
        ProfileSparse: magnitude = (draw(rng, 99) < 85) ? 0.0 : step * 1.5;
        ProfileSubThreshold: magnitude = step * real'(draw(rng, 30)) / 100.0;
        ProfileFullScale: magnitude = 32767.0;
        ProfileLarge:
        magnitude = (draw(rng, 99) < 20) ? 0.0 :
            step * (4.0 + real'(draw(rng, 5600)) / 100.0 * decay);
        default: magnitude = 0.0;
      endcase
      if (profile == ProfileFullScale) values[index] = negative ? -16'sd32767 : 16'sd32767;
      else values[index] = clamp16(negative ? -magnitude : magnitude);
    end
    // Dense blocks keep their last possible position at the end of the region
    if (profile == ProfileDense) begin
      int index = order[job.count-1];
      values[index] = clamp16(step * 2.5);
    end
  endfunction
  // verilator lint_on IMPURE
endpackage
