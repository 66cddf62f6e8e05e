// Testbench of the front-end port and the sequencer against a cycle model of the frame path.
module tb_fe_seq;
  import rp_pkg::*;
  import rp_reg_pkg::*;

  // verilator lint_off UNUSEDSIGNAL
  // Helpers take int arguments and use only their low bits.

  localparam int RESET_CYCLES = 5;
  localparam int TIMEOUT = 200000;
  localparam int GAIN_ECC_W = ecc_width(GAIN_WORD_W);
  localparam int GAIN_CODE_W = GAIN_WORD_W + GAIN_ECC_W;
  localparam int READ_OFFSET = START_LAT + ALARM_LAT;  // accept cycle to token read, less II * EGRESS_PERIODS + EGRESS_STEP

  typedef logic [GAIN_WORD_W-1:0] gain_word_t;
  typedef logic [GAIN_CODE_W-1:0] gain_code_t;
  typedef logic [FE_W-1:0] cells_t;
  typedef logic [IN_LINKS-1:0] link_mask_t;

  // CLOCK AND STIMULUS
  logic                        clk;
  logic                        rst_n;
  logic       [      FE_W-1:0] fe_cells;
  logic                        fe_strobe;
  tag_t                        fe_tag;
  cfg_t                        cfg;
  bank_cfg_t  [           1:0] bank_cfg;
  logic                        reg_wr;
  reg_addr_t                   reg_addr;
  reg_data_t                   reg_wdata;
  logic                        alarm;
  logic                        soft_reset;
  logic                        gain_we;
  logic       [           1:0] gain_idx;
  gain_word_t                  gain_wdata;
  link_cfg_t  [  IN_LINKS-1:0] link_cfg;
  logic                        golden_take;
  cells_t                      golden_word;
  cells_t                      golden_tab          [FE_WORDS];

  // DUT OUTPUTS
  logic                        accept;
  tag_t                        acc_tag;
  logic                        tag_gap;
  logic                        missing;
  logic                        strobe_seen;
  logic                        inframe;
  logic                        dropped;
  link_mask_t                  edge_valid;
  link_t      [  IN_LINKS-1:0] edge_data;
  logic       [ FAR_LINKS-1:0] far_valid;
  link_t      [ FAR_LINKS-1:0] far_data;
  logic                        raw_valid;
  logic       [      FE_W-1:0] raw_word;
  logic       [           1:0] raw_idx;
  logic                        gain_ce;
  logic                        gain_ue;
  logic                        fe_mismatch;
  seq_state_e                  state;
  logic                        expect_frame;
  tmr_bit_t                    sync_start;
  tmr_bit_t                    sync_stop;
  tmr_bit_t                    sync_period;
  maint_t     [           2:0] sync_maint;
  mem_addr_t  [           2:0] sync_base;
  logic       [           1:0] eg_cap;
  logic                        tok_rd;
  token_t                      token;
  logic                        mem_allow;
  logic                        seq_mismatch;
  logic                        golden_slot;
  logic                        displaced;
  logic                        gain_rdone;
  gain_word_t                  gain_rdata;
  logic                        bank;
  mem_addr_t                   base;
  logic                        bank_fits;
  logic                        period_start;
  logic                        start;
  logic                        tiles_stop;
  logic                        scrub_advance;
  logic                        swap_busy;
  logic                        bank_refused;
  reg_data_t                   swap_rdata;
  logic                        swap_rhit;
  logic                        swap_mismatch;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  rp_fe_port u_fe (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (soft_reset),
      .i_fe_cells    (fe_cells),
      .i_fe_strobe   (fe_strobe),
      .i_fe_tag      (fe_tag),
      .i_state       (state),
      .i_expect      (expect_frame),
      .i_golden_take (golden_take),
      .i_link_cfg    ({link_cfg, link_cfg}),
      .i_bank        (bank),
      .o_strobe      (strobe_seen),
      .o_accept      (accept),
      .o_tag         (acc_tag),
      .o_tag_gap     (tag_gap),
      .o_missing     (missing),
      .o_inframe     (inframe),
      .o_dropped     (dropped),
      .o_golden_slot (golden_slot),
      .o_displaced   (displaced),
      .i_golden_word (golden_word),
      .o_edge_valid  (edge_valid[NEAR_LINKS-1:0]),
      .o_edge_data   (edge_data[NEAR_LINKS-1:0]),
      .o_far_valid   (far_valid),
      .o_far_data    (far_data),
      .o_raw_valid   (raw_valid),
      .o_raw_word    (raw_word),
      .o_raw_idx     (raw_idx),
      .i_gain_we     (gain_we),
      .i_gain_rd     (1'b0),
      .i_gain_idx    (gain_idx),
      .i_gain_wdata  (gain_wdata),
      .o_gain_rdone  (gain_rdone),
      .o_gain_rdata  (gain_rdata),
      .o_gain_ce     (gain_ce),
      .o_gain_ue     (gain_ue),
      .o_tmr_mismatch(fe_mismatch)
  );

  // The E and S links are checked behind their corner register, at the tile inputs.
  rp_edge_reg #(
      .LINKS(FAR_LINKS)
  ) u_far (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_soft_reset(soft_reset),
      .i_link_valid(far_valid),
      .i_link_data (far_data),
      .o_link_valid(edge_valid[IN_LINKS-1:NEAR_LINKS]),
      .o_link_data (edge_data[IN_LINKS-1:NEAR_LINKS])
  );

  // The self-test finds the golden slot from the registered state and expect, as the front end
  // does, and returns golden word k in the cycle after the slot or after word k-1.
  int golden_sel = -1;

  always @(posedge clk) begin
    if (!rst_n || soft_reset) golden_sel <= -1;
    else if (golden_take && state == SEQ_RUN && expect_frame) golden_sel <= 0;
    else if (golden_sel >= 0 && golden_sel < FE_WORDS - 1) golden_sel <= golden_sel + 1;
    else golden_sel <= -1;
  end

  assign golden_word = (golden_sel >= 0) ? golden_tab[golden_sel] : '0;

  // Both banks take the same link settings here.
  rp_swap_ctrl u_swap (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_soft_reset   (soft_reset),
      .i_cfg          (cfg),
      .i_bank_cfg     (bank_cfg),
      .i_state        (state),
      .i_period_start (period_start),
      .i_start        (start),
      .i_tiles_stop   (tiles_stop),
      .i_scrub_advance(scrub_advance),
      .i_scrub_ue     (1'b0),
      .i_scrub_ue_addr('0),
      .i_scrub_ue_mem (1'b0),
      .i_scrub_ue_tile('0),
      .i_wr           (reg_wr),
      .i_addr         (reg_addr),
      .i_wdata        (reg_wdata),
      .i_swap_req     (1'b0),
      .i_fault_clr    (1'b0),
      .i_bank_wr      (2'b00),
      .i_mem_busy     (1'b0),
      .o_bank         (bank),
      .o_base         (base),
      .o_bank_fits    (bank_fits),
      .o_busy         (swap_busy),
      .o_refused      (bank_refused),
      .o_rdata        (swap_rdata),
      .o_rhit         (swap_rhit),
      .o_tmr_mismatch (swap_mismatch)
  );

  rp_sequencer u_seq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_soft_reset   (soft_reset),
      .i_cfg          (cfg),
      .i_bank_cfg     (bank_cfg),
      .i_bank         (bank),
      .i_base         (base),
      .i_bank_fits    (bank_fits),
      .i_reg_wr       (1'b0),
      .i_strobe       (strobe_seen),
      .i_accept       (accept),
      .i_tag          (acc_tag),
      .i_tag_gap      (tag_gap),
      .i_selftest     (golden_slot),
      .i_inframe      (inframe),
      .i_alarm        (alarm),
      .i_mem_req      (3'b000),
      .i_maint_armed  (3'b000),
      .o_state        (state),
      .o_expect       (expect_frame),
      .o_sync_start   (sync_start),
      .o_sync_stop    (sync_stop),
      .o_sync_period  (sync_period),
      .o_sync_maint   (sync_maint),
      .o_sync_base    (sync_base),
      .o_eg_cap       (eg_cap),
      .o_tok_rd       (tok_rd),
      .o_token        (token),
      .o_mem_allow    (mem_allow),
      .o_period_start (period_start),
      .o_start        (start),
      .o_tiles_stop   (tiles_stop),
      .o_scrub_advance(scrub_advance),
      .o_tmr_mismatch (seq_mismatch)
  );

  // REFERENCE CODE AND GAIN
  function automatic logic [GAIN_ECC_W-1:0] ref_check(input gain_word_t data);
    logic [GAIN_ECC_W-1:0] check;
    int pos;
    check = '0;
    pos   = 2;
    for (int i = 0; i < GAIN_WORD_W; i++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int j = 0; j < GAIN_ECC_W - 1; j++) begin
        if (((pos >> j) & 1) != 0) check[j] ^= data[i];
      end
    end
    check[GAIN_ECC_W-1] = (^data) ^ (^check[GAIN_ECC_W-2:0]);
    return check;
  endfunction

  function automatic gain_code_t ref_code(input gain_word_t data);
    return {ref_check(data), data};
  endfunction

  function automatic act_t [FE_CELLS-1:0] ref_act(input cells_t cells, input gain_word_t gains);
    act_t [FE_CELLS-1:0] acts;
    for (int j = 0; j < FE_CELLS; j++) begin
      int cell_value;
      int gain;
      int a;
      cell_value = int'(cells[j*CELL_W+:CELL_W]);
      gain = int'(gains[j*GAIN_ENTRY_W+:GAIN_W]);
      a = (cell_value * gain + 128) >> 8;
      if (a > 255) a = 255;
      if (gains[j*GAIN_ENTRY_W+GAIN_W]) a = 0;
      acts[j] = 8'(a);
    end
    return acts;
  endfunction

  // MODEL STATE
  typedef struct {
    bit   valid;
    tag_t tag;
    bit   gap;
    bit   invalid;
    bit   ecc;
    bit   selftest;
    int   acc_cycle;
    int   rd_cycle;
  } frame_t;

  typedef struct {
    bit start;
    bit stop;
    bit period;
  } sync_t;

  typedef struct {
    int pin_cycle;
    int idx;
  } raw_t;

  // Classification of one cycle, which the front end presents in the next
  typedef struct {
    bit   accept;
    tag_t tag;
    bit   gap;
    bit   missing;
    bit   inframe;
    bit   dropped;
    bit   golden;
    bit   displaced;
  } event_t;

  int                          cyc;
  int                          errors = 0;
  bit                          checking = 0;

  // pins per cycle
  logic                        pin_strobe          [int];
  tag_t                        pin_tag             [int];
  logic       [      FE_W-1:0] pin_cells           [int];
  int                          strobe_plan         [int];
  bit                          alarm_plan          [int];
  bit                          soft_plan           [int];

  // model of the gain table data as the decoder returns it
  gain_word_t                  gain_eff            [FE_WORDS];

  seq_state_e                  m_state;
  int                          m_t0;
  int                          m_ii;
  int                          m_ep;
  int                          m_es;
  bit                          m_tiles;
  int                          m_stop_cycle;
  int                          m_last_acc;
  tag_t                        m_last_tag;
  frame_t                      frames              [       $];
  int                          rd_plan             [int];  // cycle to frame index
  bit                          cap0_plan           [int];
  bit                          cap1_plan           [int];
  sync_t                       sync_plan           [int];
  link_t      [  IN_LINKS-1:0] edge_plan           [int];
  link_mask_t                  edge_mask           [int];
  raw_t                        raw_plan            [int];
  int                          gold_plan           [int];  // cycle to golden word index
  bit                          take_plan           [int];
  bit                          hard_plan           [int];
  link_cfg_t  [  IN_LINKS-1:0] m_link;
  token_t                      tok_seen            [int];  // last valid token read per tag
  bit                          exit_ok_prev;
  int                          exit_ok_since;
  event_t                      ev_due;

  // coverage of the events the scenarios aim at
  int                          n_accept = 0;
  int                          n_missing = 0;
  int                          n_gap = 0;
  int                          n_offphase = 0;
  int                          n_inframe = 0;
  int                          n_dropped = 0;
  int                          n_reads = 0;
  int                          n_reads_invalid = 0;
  int                          n_reads_ecc = 0;
  int                          n_stop = 0;
  int                          n_edge = 0;
  int                          n_golden = 0;
  int                          n_displaced = 0;
  int                          n_gain_ce = 0;
  int                          n_gain_ue = 0;
  int                          n_starts = 0;
  int                          n_quick_relock = 0;
  int                          n_soft = 0;
  int                          n_soft_first = 0;

  function automatic void fail(input string msg);
    $display("FAIL cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  function automatic bit cfg_ok(input cfg_t c, input bank_cfg_t b);
    return (int'(c.ii) >= II_MIN_DEFAULT) && (int'(c.ii) <= II_MAX) &&
           (int'(b.egress_periods) <= EGRESS_PERIODS_MAX) && (int'(b.egress_step) <= int'(c.ii) - 3) &&
           ((int'(b.prologue) + 1) * int'(c.ii) <= BANK_DEPTH);
  endfunction

  function automatic bit in_flight(input int c);
    foreach (frames[i]) begin
      if (frames[i].valid && frames[i].rd_cycle >= c) return 1;
    end
    return 0;
  endfunction

  function automatic void add_boundary(input int c, input bit acc, input tag_t tag, input bit gap,
                                      input bit golden);
    frame_t f;
    f.valid = acc;
    f.selftest = golden;
    f.tag = tag;
    f.gap = gap;
    f.invalid = 0;
    f.ecc = 0;
    f.acc_cycle = c;
    f.rd_cycle = c + m_ep * m_ii + m_es + READ_OFFSET;
    frames.push_back(f);
    rd_plan[f.rd_cycle] = frames.size() - 1;
  endfunction

  // Word k of a frame, at the raw tap in cycle c, reaches every link in cycle c + 2
  function automatic void plan_links(input int c, input cells_t cells, input gain_word_t gains);
    act_t [FE_CELLS-1:0] acts;
    acts = ref_act(cells, gains);
    for (int l = 0; l < IN_LINKS; l++) begin
      int q;
      int t;
      q = int'(m_link[l].pair);
      t = c + 2;
      if (!edge_mask.exists(t)) begin
        edge_mask[t] = '0;
        edge_plan[t] = '0;
      end
      if (edge_mask[t][l]) fail($sformatf("model plans two words on link %0d in cycle %0d", l, t));
      edge_mask[t][l] = 1'b1;
      edge_plan[t][l] = {acts[2*q+1], acts[2*q]};
    end
  endfunction

  function automatic void check_links(input int c);
    link_mask_t mask;
    mask = edge_mask.exists(c) ? edge_mask[c] : '0;
    if (edge_valid !== mask) fail($sformatf("edge valid %h, model %h", edge_valid, mask));
    for (int l = 0; l < IN_LINKS; l++) begin
      if (mask[l] && edge_data[l] !== edge_plan[c][l])
        fail($sformatf("link %0d: %h, model %h", l, edge_data[l], edge_plan[c][l]));
    end
    n_edge += $countones(mask);
  endfunction

  // The classification of the cycle before, from the front end's event register
  function automatic void check_events();
    event_t e;
    e = ev_due;
    if (accept !== e.accept) fail($sformatf("accept %b, model %b", accept, e.accept));
    if (e.accept && acc_tag !== e.tag) fail($sformatf("tag %h, model %h", acc_tag, e.tag));
    if (e.accept && tag_gap !== e.gap) fail($sformatf("tag gap %b, model %b", tag_gap, e.gap));
    if (missing !== e.missing) fail($sformatf("missing %b, model %b", missing, e.missing));
    if (inframe !== e.inframe) fail($sformatf("in-frame %b, model %b", inframe, e.inframe));
    if (dropped !== e.dropped) fail($sformatf("dropped %b, model %b", dropped, e.dropped));
    if (golden_slot !== e.golden) fail($sformatf("golden slot %b, model %b", golden_slot, e.golden));
    if (displaced !== e.displaced)
      fail($sformatf("displaced %b, model %b", displaced, e.displaced));
    ev_due = '{default: 0};
  endfunction

  function automatic void plan_period(input int c);
    cap0_plan[c+START_LAT-1+m_es] = 1;
    cap1_plan[c+START_LAT+m_es]   = 1;
  endfunction

  // The first strobe classified after a soft reset
  function automatic bit acc_after_soft(input bit s, input tag_t tg);
    return s && (m_state == SEQ_ARMED) && (tg != 0);
  endfunction

  // SOFT-RESET STEP
  // Nothing is classified; the strobe sampled in this cycle is lost, the tiles are stopped if
  // they count, and every frame in flight is dropped. The read and the captures leave
  // registers loaded before the soft reset, so they follow the plan of this cycle, and the
  // egress drops them. The expect register and the event register were loaded before it too,
  // and the raw tap shows the word of the cycle before, which goes no further.
  task automatic soft_step(input int c);
    bit counting;
    bit read_due;
    bit m_expect;
    counting = m_state inside {SEQ_RUN, SEQ_DRAIN, SEQ_STOPPING};
    read_due = rd_plan.exists(c) && frames.size() > rd_plan[c] && frames[rd_plan[c]].rd_cycle == c;
    m_expect = (m_state == SEQ_RUN) && (c > m_t0) && ((c - m_t0) % m_ii == 0);
    if (state !== m_state) fail($sformatf("state %s, model %s", state.name(), m_state.name()));
    if (expect_frame !== m_expect) fail($sformatf("expect %b, model %b", expect_frame, m_expect));
    if (strobe_seen !== (pin_strobe.exists(c - 1) ? pin_strobe[c-1] : 1'b0))
      fail("sampled strobe in the soft-reset cycle");
    check_events();
    if (tok_rd && !read_due) fail("token read in the soft-reset cycle outside a read cycle");
    if (read_due && frames[rd_plan[c]].valid && (!tok_rd || !token.valid || token.tag !== frames[rd_plan[c]].tag))
      fail("token due in the soft-reset cycle not presented");
    if (eg_cap !== {cap1_plan.exists(c), cap0_plan.exists(c)})
      fail($sformatf("captures %b in the soft-reset cycle off the plan", eg_cap));
    if (raw_plan.exists(c)) begin
      if (!raw_valid || raw_word !== pin_cells[raw_plan[c].pin_cycle] ||
          int'(raw_idx) != raw_plan[c].idx)
        fail("raw word in the soft-reset cycle");
    end else if (raw_valid) begin
      fail("raw word in the soft-reset cycle outside an accepted frame");
    end
    if (sync_plan.exists(c)) begin
      sync_t sy;
      sy = sync_plan[c];
      if (sync_start !== {3{sy.start}} || sync_stop !== {3{sy.stop}} ||
          sync_period !== {3{sy.period}})
        fail("syncs in the soft-reset cycle");
      n_stop += sy.stop;
    end
    check_links(c);
    n_soft++;

    // drop what is in flight
    frames.delete();
    rd_plan.delete();
    foreach (cap0_plan[k]) if (k >= c) cap0_plan.delete(k);
    foreach (cap1_plan[k]) if (k >= c) cap1_plan.delete(k);
    foreach (sync_plan[k]) if (k > c) sync_plan.delete(k);
    foreach (edge_plan[k]) if (k > c) edge_plan.delete(k);
    foreach (edge_mask[k]) if (k > c) edge_mask.delete(k);
    foreach (raw_plan[k]) if (k >= c) raw_plan.delete(k);
    foreach (gold_plan[k]) if (k >= c) gold_plan.delete(k);
    m_last_acc = -100;
    if (counting) begin
      sync_t sy;
      sy = '{start: 0, stop: 1, period: 0};
      sync_plan[c+1] = sy;
      m_tiles = 0;
    end
    exit_ok_prev = 0;
    case (m_state)
      SEQ_ARMED, SEQ_RUN, SEQ_DRAIN: m_state = SEQ_ARMED;
      SEQ_STOPPING: m_state = SEQ_CONFIG;
      default: ;
    endcase
  endtask

  // MAINTENANCE SLOTS
  // Zeroing takes one slot in each INIT cycle. A running period has the slot of its reserved
  // step, which leaves with the next boundary. A stopped array has one slot every 32 cycles,
  // counted from the stop, and none in a start cycle. With no tile armed and no command, every
  // slot may arm a rewrite and the scrub address moves on after every slot.
  int     m_zero;
  int     m_ptr;
  int     m_slot_count;
  maint_t maint_plan[int];
  int     n_slots_run;
  int     n_slots_stopped;

  task automatic maint_step(input int c, input seq_state_e state_before, input bit run_before);
    maint_t m;
    maint_t got;
    bit zero;
    bit start_now;
    bit run_slot;
    bit stop_slot;
    // The arm bit and the address count only in a slot.
    m = maint_plan.exists(c) ? maint_plan[c] : '0;
    got = sync_maint[0];
    if (sync_maint[1] !== got || sync_maint[2] !== got) fail("maintenance sync copies differ");
    if (got.slot !== m.slot || got.zero !== m.zero || (m.slot && (got.arm !== m.arm
        || got.addr !== m.addr)))
      fail($sformatf("maintenance sync %h, model %h", got, m));
    n_slots_run += int'(m.slot && !m.zero && run_before);
    n_slots_stopped += int'(m.slot && !m.zero && !run_before);

    zero      = (state_before == SEQ_INIT);
    start_now = !run_before && m_tiles;
    run_slot  = run_before && ((c + 1 - m_t0) % m_ii == 0);
    stop_slot = !run_before && !zero && !start_now && (m_slot_count == 31);
    m         = '0;
    m.slot    = zero || run_slot || stop_slot;
    m.zero    = zero;
    m.arm     = !zero;
    m.addr    = MAINT_ADDR_W'(zero ? 2 * m_zero : m_ptr);
    if (m.slot) maint_plan[c+1] = m;
    m_slot_count = (run_before || zero) ? 0 : (m_slot_count + 1) % 32;
    if (zero) begin
      m_zero++;
      m_ptr = (2 * m_zero) % (2 * MEM_DEPTH);
    end else if (m.slot) begin
      m_ptr = (m_ptr + 1) % (2 * MEM_DEPTH);
    end
  endtask

  // BANK BASE
  // The copies agree in every cycle, and with every period sync they carry the kernel base of
  // the bank written in CONFIG, 128 times the bank with no prologue.
  bit m_bank;
  bit bank_writing;
  int n_base_bank1;

  always @(negedge clk) begin
    if (checking) begin
      for (int k = 1; k < 3; k++) begin
        if (sync_base[k] !== sync_base[0]) fail($sformatf("base copy %0d differs", k));
      end
      if (sync_period[0] && int'(sync_base[0]) != BANK_DEPTH * int'(m_bank))
        fail($sformatf(
             "base %0d with a period sync, model %0d", sync_base[0], BANK_DEPTH * int'(m_bank)));
      if (!bank_writing && bank !== m_bank)
        fail($sformatf("active bank %b, model %b", bank, m_bank));
      if (bank_refused) fail("BANK write refused");
      n_base_bank1 <= n_base_bank1 + int'(m_bank && sync_period[0]);
    end
  end

  // MODEL STEP
  // Classifies the strobe seen one cycle earlier and plans the outputs that follow from it.
  task automatic model_step(input int c);
    bit s;
    tag_t tg;
    bit m_expect;
    bit acc;
    bit infr;
    bit off;
    bit drop;
    bit miss;
    bit gap;
    bit gold;
    bit boundary;
    bit counting;
    bit stop_here;
    seq_state_e nxt;
    sync_t sy;

    if (soft_plan.exists(c)) begin
      soft_step(c);
      return;
    end
    s = pin_strobe.exists(c - 1) ? pin_strobe[c-1] : 1'b0;
    tg = pin_tag.exists(c - 1) ? pin_tag[c-1] : '0;
    counting = m_state inside {SEQ_RUN, SEQ_DRAIN, SEQ_STOPPING};
    if (soft_plan.exists(c - 1) && acc_after_soft(s, tg)) n_soft_first++;
    boundary = counting && (c > m_t0) && ((c - m_t0) % m_ii == 0);
    m_expect = (m_state == SEQ_RUN) && boundary;
    gold = m_expect && take_plan.exists(c);
    acc = (s && ((m_state == SEQ_ARMED) || m_expect)) || gold;
    infr = s && !acc && (m_last_acc >= 0) && (c - m_last_acc >= 1) && (c - m_last_acc <= 3);
    off = s && !acc && !infr && (m_state == SEQ_RUN);
    drop = s && !acc;
    miss = m_expect && !s;
    gap = s && acc && (m_state == SEQ_RUN) && (tg != m_last_tag + 8'd1);
    if (gold && !s) tg = m_last_tag + 8'd1;

    // classification, presented by the front end in the next cycle
    if (state !== m_state) fail($sformatf("state %s, model %s", state.name(), m_state.name()));
    if (expect_frame !== m_expect) fail($sformatf("expect %b, model %b", expect_frame, m_expect));
    if (strobe_seen !== s) fail($sformatf("sampled strobe %b, model %b", strobe_seen, s));
    if (mem_allow !== (m_state == SEQ_CONFIG)) fail("mem_allow");
    if (fe_mismatch || seq_mismatch || swap_mismatch) fail("TMR mismatch without an upset");
    check_events();
    ev_due = '{
        accept: acc,
        tag: tg,
        gap: gap,
        missing: miss,
        inframe: infr,
        dropped: drop,
        golden: gold,
        displaced: gold && s
    };
    n_accept += acc;
    n_missing += miss;
    n_gap += gap;
    n_inframe += infr;
    n_offphase += off;
    n_dropped += drop;
    n_golden += gold;
    n_displaced += gold && s;

    // front-end words of an accepted frame, from the word stage
    if (acc) begin
      for (int k = 0; k < FE_WORDS; k++) begin
        raw_t r;
        r.pin_cycle = c - 1 + k;
        r.idx = k;
        if (gold) gold_plan[c+1+k] = k;
        else raw_plan[c+1+k] = r;
      end
      m_last_acc = c;
      if (s) m_last_tag = tg;
    end

    // periods and syncs
    stop_here = 0;
    if ((m_state == SEQ_ARMED) && acc) begin
      m_t0 = c;
      m_tiles = 1;
      frames.delete();
      add_boundary(c, 1, tg, 0, 0);
      sy = '{start: 1, stop: 0, period: 1};
      sync_plan[c+1] = sy;
      plan_period(c);
      n_starts++;
      n_quick_relock += (c == m_stop_cycle + 1);
    end else if (boundary) begin
      add_boundary(c, acc, tg, gap, gold);
      if (m_tiles) begin
        if ((m_state == SEQ_STOPPING) || ((m_state == SEQ_DRAIN) && !in_flight(c))) begin
          sy = '{start: 0, stop: 1, period: 0};
          m_tiles = 0;
          m_stop_cycle = c;
          stop_here = 1;
        end else begin
          sy = '{start: 0, stop: 0, period: 1};
          plan_period(c);
        end
        sync_plan[c+1] = sy;
      end
    end

    // flags of frames in flight
    if (infr) begin
      foreach (frames[i])
      if (frames[i].valid && frames[i].acc_cycle == m_last_acc) frames[i].invalid = 1;
    end
    // The token leaves a register, so an alarm in the read cycle comes too late for it
    foreach (frames[i]) begin
      if (frames[i].valid && frames[i].acc_cycle <= c && frames[i].rd_cycle >= c) begin
        if (alarm && frames[i].rd_cycle > c) frames[i].ecc = 1;
        if (m_state == SEQ_STOPPING) frames[i].invalid = 1;
      end
    end

    // token read
    if (rd_plan.exists(c) && frames.size() > rd_plan[c] && frames[rd_plan[c]].rd_cycle == c) begin
      frame_t f;
      f = frames[rd_plan[c]];
      if (f.valid) begin
        tok_seen[int'(token.tag)] = token;
        n_reads++;
        n_reads_invalid += f.invalid;
        n_reads_ecc += f.ecc;
        if (!tok_rd || !token.valid) fail($sformatf("token of tag %h not read", f.tag));
        else if (token.tag !== f.tag || token.flags.tag_gap !== f.gap ||
                 token.flags.invalid !== f.invalid || token.flags.ecc !== f.ecc ||
                 token.flags.selftest !== f.selftest)
          fail($sformatf(
               "token tag %h flags %b, model tag %h gap %b ecc %b invalid %b",
               token.tag,
               token.flags,
               f.tag,
               f.gap,
               f.ecc,
               f.invalid
               ));
      end else if (tok_rd && token.valid) begin
        fail("empty slot read as valid");
      end
    end else if (tok_rd) begin
      fail("token read outside a read cycle");
    end

    // egress captures and syncs
    if (eg_cap[0] !== cap0_plan.exists(c)) fail($sformatf("eg_cap[0] %b", eg_cap[0]));
    if (eg_cap[1] !== cap1_plan.exists(c)) fail($sformatf("eg_cap[1] %b", eg_cap[1]));
    sy = sync_plan.exists(c) ? sync_plan[c] : '{start: 0, stop: 0, period: 0};
    if (sync_start !== {3{sy.start}} || sync_stop !== {3{sy.stop}} ||
        sync_period !== {3{sy.period}})
      fail($sformatf(
           "syncs start %b stop %b period %b, model %b %b %b",
           sync_start,
           sync_stop,
           sync_period,
           sy.start,
           sy.stop,
           sy.period
           ));
    n_stop += sy.stop;

    // raw tap and edge links
    if (raw_plan.exists(c)) begin
      cells_t word;
      word = pin_cells[raw_plan[c].pin_cycle];
      if (!raw_valid || raw_word !== word || int'(raw_idx) != raw_plan[c].idx) fail("raw word");
      plan_links(c, word, gain_eff[raw_plan[c].idx]);
    end else if (raw_valid) begin
      fail("raw word outside an accepted frame");
    end
    if (gold_plan.exists(c)) begin
      plan_links(c, golden_tab[gold_plan[c]], gain_eff[gold_plan[c]]);
    end
    check_links(c);
    n_gain_ce += gain_ce;
    n_gain_ue += gain_ue;

    // next state
    nxt = m_state;
    case (m_state)
      SEQ_INIT: if (m_zero == MEM_DEPTH - 1) nxt = SEQ_CONFIG;
      SEQ_CONFIG: begin
        if (cfg.run_req && cfg_ok(cfg, bank_cfg[m_bank])) begin
          nxt  = SEQ_ARMED;
          m_ii = int'(cfg.ii);
          m_link = link_cfg;
          m_ep = int'(bank_cfg[m_bank].egress_periods);
          m_es = int'(bank_cfg[m_bank].egress_step);
        end
      end
      SEQ_ARMED: begin
        if (acc) nxt = SEQ_RUN;
        else if (!cfg.run_req) nxt = SEQ_CONFIG;
      end
      SEQ_RUN: begin
        if (!cfg.run_req) nxt = SEQ_STOPPING;
        else if (off || infr) nxt = SEQ_DRAIN;
      end
      SEQ_DRAIN: begin
        if (!cfg.run_req) nxt = SEQ_STOPPING;
        else if (stop_here) nxt = SEQ_ARMED;
      end
      default:  ;
    endcase

    // The stop is legal once the tiles have stopped and every valid token has been read.
    if (m_state == SEQ_STOPPING) begin
      bit exit_ok;
      exit_ok = !m_tiles && (c > m_stop_cycle) && !in_flight(c);
      if (exit_ok && !exit_ok_prev) exit_ok_since = c;
      if (exit_ok && (c - exit_ok_since > m_ii + 6)) fail("STOPPING does not end");
      exit_ok_prev = exit_ok;
    end else begin
      exit_ok_prev = 0;
    end
    m_state = nxt;
  endtask

  // The exit from STOPPING is taken from the design and checked for legality above.
  task automatic follow_stop_exit();
    if (m_state == SEQ_STOPPING && u_seq.state_nxt == SEQ_CONFIG) begin
      if (!exit_ok_prev) fail("STOPPING ends with a token in flight or the tiles running");
      m_state = SEQ_CONFIG;
    end
  endtask

  // CYCLE LOOP
  initial begin
    cyc = 0;
    forever begin
      seq_state_e state_before;
      bit run_before;
      @(posedge clk);
      pin_strobe[cyc] = fe_strobe;
      pin_tag[cyc] = fe_tag;
      pin_cells[cyc] = fe_cells;
      if (checking) begin
        state_before = m_state;
        run_before = m_tiles;
        model_step(cyc);
        if (state_before == SEQ_STOPPING) follow_stop_exit();
        maint_step(cyc, state_before, run_before);
      end
      cyc = cyc + 1;
    end
  end

  // PIN DRIVER
  always @(negedge clk) begin
    rst_n <= (cyc >= RESET_CYCLES) && !hard_plan.exists(cyc);
    golden_take <= take_plan.exists(cyc);
    fe_strobe <= strobe_plan.exists(cyc);
    fe_tag <= strobe_plan.exists(cyc) ? tag_t'(strobe_plan[cyc]) : tag_t'($urandom);
    for (int j = 0; j < FE_CELLS; j++) fe_cells[j*CELL_W+:CELL_W] <= CELL_W'($urandom);
    alarm <= alarm_plan.exists(cyc);
    soft_reset <= soft_plan.exists(cyc);
  end

  // SCENARIO HELPERS
  task automatic wait_cycle(input int c);
    while (cyc < c) @(negedge clk);
  endtask

  task automatic wait_state(input seq_state_e s, input int limit);
    int t;
    t = cyc + limit;
    while (state != s && cyc < t) @(negedge clk);
    if (state != s) fail($sformatf("state %s not reached", s.name()));
  endtask

  task automatic write_gain(input int idx, input gain_word_t data);
    @(negedge clk);
    gain_we <= 1'b1;
    gain_idx <= 2'(idx);
    gain_wdata <= data;
    gain_eff[idx] = data;
    @(negedge clk);
    gain_we <= 1'b0;
  endtask

  function automatic gain_code_t gain_code(input int k);
    case (k)
      0: return u_fe.u_gain_table.u_ram.g_word[0].u_word.word_r;
      1: return u_fe.u_gain_table.u_ram.g_word[1].u_word.word_r;
      2: return u_fe.u_gain_table.u_ram.g_word[2].u_word.word_r;
      default: return u_fe.u_gain_table.u_ram.g_word[3].u_word.word_r;
    endcase
  endfunction

  task automatic random_gains();
    for (int k = 0; k < FE_WORDS; k++) begin
      gain_word_t data;
      for (int j = 0; j < FE_CELLS; j++) begin
        data[j*GAIN_ENTRY_W+:GAIN_W] = GAIN_W'($urandom);
        data[j*GAIN_ENTRY_W+GAIN_W]  = ($urandom % 8) == 0;
      end
      write_gain(k, data);
    end
    @(negedge clk);
    for (int k = 0; k < FE_WORDS; k++) begin
      if (gain_code(k) !== ref_code(gain_eff[k])) fail($sformatf("table word %0d code", k));
    end
  endtask

  task automatic configure(input int ii, input int ep, input int es);
    @(negedge clk);
    cfg.ii <= ii_t'(ii);
    bank_cfg[m_bank].egress_periods <= 3'(ep);
    bank_cfg[m_bank].egress_step <= step_t'(es);
    cfg.run_req <= 1'b1;
    wait_state(SEQ_ARMED, 10);
  endtask

  // Frames every II cycles from cycle first; a tag below zero in tags leaves the slot empty.
  task automatic plan_frames(input int first, input int ii, input int tags[$]);
    foreach (tags[n]) begin
      if (tags[n] >= 0) strobe_plan[first+n*ii] = tags[n];
    end
  endtask

  task automatic set_bank(input bit value);
    if (state != SEQ_CONFIG) fail("bank changed outside CONFIG");
    @(negedge clk);
    bank_writing = 1;
    reg_wr <= 1'b1;
    reg_addr <= ADDR_BANK;
    reg_wdata <= reg_data_t'(value);
    @(negedge clk);
    reg_wr <= 1'b0;
    m_bank = value;
    // the bank reaches the base copies two cycles later
    wait_cycle(cyc + 3);
    bank_writing = 0;
  endtask

  task automatic stop_run(input int limit);
    @(negedge clk);
    cfg.run_req <= 1'b0;
    wait_state(SEQ_CONFIG, limit);
  endtask

  // LINK SETTINGS
  function automatic void default_links();
    for (int l = 0; l < IN_LINKS; l++) link_cfg[l] = '{pair: PAIR_W'(l % PAIRS)};
  endfunction

  // Pattern n gives link l pair l + n, so eight patterns give every link every pair.
  task automatic set_links(input int n);
    if (state != SEQ_CONFIG) fail("link settings changed outside CONFIG");
    for (int l = 0; l < IN_LINKS; l++) begin
      link_cfg[l] = '{pair: PAIR_W'(l + n)};
    end
  endtask

  // Reset alone for cycles first to first + length - 1. The model restarts as after power-up.
  task automatic hard_reset(input int first, input int length);
    for (int c = first; c < first + length; c++) hard_plan[c] = 1;
    wait_cycle(first + 1);
    checking = 0;
    m_state = SEQ_INIT;
    m_t0 = 0;
    m_tiles = 0;
    m_last_acc = -100;
    m_stop_cycle = -100;
    m_last_tag = '0;
    m_zero = 0;
    m_ptr = 0;
    m_slot_count = 0;
    maint_plan.delete();
    exit_ok_prev = 0;
    frames.delete();
    rd_plan.delete();
    cap0_plan.delete();
    cap1_plan.delete();
    sync_plan.delete();
    edge_plan.delete();
    edge_mask.delete();
    raw_plan.delete();
    gold_plan.delete();
    ev_due = '{default: 0};
    for (int k = 0; k < FE_WORDS; k++) gain_eff[k] = '0;
    wait_cycle(first + length);
    checking = 1;
  endtask

  function automatic int frame_read(input int strobe_cycle, input int ii, input int ep,
                                    input int es);
    return strobe_cycle + 1 + ep * ii + es + READ_OFFSET;
  endfunction

  // SCENARIOS
  initial begin
    int c0;
    int c1;
    int tags[$];
    int reads_before;
    int sweep_ii[2] = '{16, 64};

    rst_n = 1'b0;
    fe_strobe = 1'b0;
    fe_tag = '0;
    fe_cells = '0;
    m_zero = 0;
    m_ptr = 0;
    m_slot_count = 0;
    n_slots_run = 0;
    n_slots_stopped = 0;
    n_base_bank1 = 0;
    cfg = '0;
    cfg.ii = ii_t'(32);
    bank_cfg = '0;
    m_bank = 0;
    bank_writing = 0;
    reg_wr = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    alarm = 1'b0;
    soft_reset = 1'b0;
    gain_we = 1'b0;
    gain_idx = '0;
    gain_wdata = '0;
    golden_take = 1'b0;
    default_links();
    m_link = link_cfg;
    for (int k = 0; k < FE_WORDS; k++) golden_tab[k] = '0;
    m_state = SEQ_INIT;
    m_t0 = 0;
    m_ii = 32;
    m_tiles = 0;
    m_last_acc = -100;
    m_stop_cycle = -100;
    m_last_tag = '0;
    for (int k = 0; k < FE_WORDS; k++) gain_eff[k] = '0;
    void'($urandom(32'h5eed_0001));

    // reset and INIT
    strobe_plan[RESET_CYCLES] = 1;
    strobe_plan[RESET_CYCLES+20] = 2;
    wait_cycle(RESET_CYCLES);
    checking = 1;
    wait_state(SEQ_CONFIG, MEM_DEPTH + 16);
    if (m_zero != MEM_DEPTH) fail($sformatf("%0d zeroing slots", m_zero));
    if (n_dropped != 2) fail("strobes after reset and in INIT not dropped");

    // table and a strobe in CONFIG
    random_gains();
    strobe_plan[cyc+3] = 3;
    wait_cycle(cyc + 10);
    if (n_dropped != 3) fail("strobe in CONFIG not dropped");

    // ARMED returns to CONFIG when the run request clears
    configure(16, 0, 13);
    stop_run(5);

    // II 16, step at its limit: missing slot, tag gap, off-phase strobe, relock
    set_links(3);
    configure(16, 0, 13);
    c0   = cyc + 10;
    tags = {10, 11, 12, -1, 14, 20, 21, 22};
    plan_frames(c0, 16, tags);
    alarm_plan[c0+30] = 1;
    strobe_plan[c0+8*16-1] = 48;
    strobe_plan[c0+8*16] = 49;
    wait_cycle(c0 + 8 * 16 + 2);
    if (state != SEQ_DRAIN) fail("off-phase strobe did not drain");
    wait_state(SEQ_ARMED, 100);
    wait_cycle(cyc + 2);
    if (n_stop != 1) fail("no stop sync after drain");
    // the slot after the missing one is a tag gap too
    if (n_missing != 1 || n_gap != 2 || n_offphase != 1) fail("missing, gap or off-phase not seen");

    // relock, then an in-frame strobe two cycles into a frame
    c1   = cyc + 7;
    tags = {40, 41, 42, 43};
    plan_frames(c1, 16, tags);
    strobe_plan[c1+2*16+2] = 85;
    // relock strobe at the pins in the cycle of the stop boundary, read of frame 2 plus 12
    strobe_plan[c1+4*16+1] = 60;
    wait_cycle(c1 + 2 * 16 + 4);
    if (state != SEQ_DRAIN || n_inframe != 1) fail("in-frame strobe did not drain");
    wait_state(SEQ_ARMED, 100);
    if (n_reads_invalid != 1) fail("frame cut by the in-frame strobe not invalid");

    // relock in the first ARMED cycle, then a configure request with frames in flight
    c1   = c1 + 4 * 16 + 1;
    tags = {60, 61, 62, 63, 64, 65};
    plan_frames(c1, 16, tags);
    wait_cycle(c1 + 5 * 16 + 8);
    reads_before = n_reads_invalid;
    stop_run(200);
    if (n_reads_invalid == reads_before) fail("no token left invalid after the stop");

    // II 32, six periods to egress, step at its limit, alarms at the edge of flight
    random_gains();
    set_links(1);
    configure(32, 6, 29);
    c0   = cyc + 4;
    tags = {};
    for (int n = 0; n < 12; n++) tags.push_back(100 + n);
    tags[5] = -1;
    plan_frames(c0, 32, tags);
    // alarm in the cycle before the read of frame 2 and in the read cycle of frame 10
    alarm_plan[frame_read(c0+2*32, 32, 6, 29)-1] = 1;
    alarm_plan[frame_read(c0+10*32, 32, 6, 29)] = 1;
    reads_before = n_reads;
    wait_cycle(c0 + 20 * 32);
    if (n_reads - reads_before != 11) fail("II 32 frames not all read");
    if (!tok_seen[102].flags.ecc) fail("alarm in the cycle before the read did not flag the frame");
    if (!tok_seen[109].flags.ecc) fail("alarm did not flag a frame accepted before it");
    if (tok_seen[110].flags.ecc) fail("alarm in the read cycle flagged the frame");
    if (!tok_seen[111].flags.ecc) fail("alarm did not flag a later frame in flight");
    if (tok_seen[101].flags.ecc) fail("frame read before the alarms carries the ECC flag");
    stop_run(400);

    // II 64, no egress delay, bank 1
    random_gains();
    set_links(2);
    set_bank(1);
    configure(64, 0, 61);
    c0   = cyc + 9;
    tags = {200, 201, 202, 203, 205};
    plan_frames(c0, 64, tags);
    wait_cycle(c0 + 5 * 64 + 80);
    stop_run(200);
    set_bank(0);

    // stop whose first STOPPING cycle is a read cycle, with egress steps wrapping past the stop
    configure(16, 0, 13);
    c0   = cyc + 3;
    tags = {70, 71, 72};
    plan_frames(c0, 16, tags);
    wait_cycle(frame_read(c0 + 2 * 16, 16, 0, 13) - 1);
    cfg.run_req <= 1'b0;
    wait_state(SEQ_CONFIG, 100);
    if (!tok_seen.exists(72) || !tok_seen[72].flags.invalid)
      fail("frame read in the first STOPPING cycle not invalid");
    if (tok_seen[71].flags.invalid) fail("frame read before the stop invalid");

    // II 16, six periods: the table wraps and the token of period n is read in period n+7
    configure(16, 6, 13);
    c0   = cyc + 5;
    tags = {};
    for (int n = 0; n < 24; n++) tags.push_back(n == 9 ? -1 : (250 + n) % 256);
    plan_frames(c0, 16, tags);
    alarm_plan[c0+100] = 1;
    reads_before = n_reads;
    wait_cycle(c0 + 24 * 16 + 7 * 16 + 30);
    if (n_reads - reads_before != 23)
      fail($sformatf("II 16: %0d frames read, 23 sent", n_reads - reads_before));
    stop_run(200);

    // II 64, six periods, egress at step 0, stop with frames in flight
    configure(64, 6, 0);
    c0   = cyc + 4;
    tags = {7, 8, 9, 10, 11, 12, 13, 14, 15, 16};
    plan_frames(c0, 64, tags);
    wait_cycle(c0 + 9 * 64 + 20);
    stop_run(1000);

    // no table event before the first planted error, the cycles after reset included
    if (n_gain_ce != 0 || n_gain_ue != 0) begin
      fail($sformatf("%0d corrected and %0d uncorrectable gain events with a clean table",
                     n_gain_ce, n_gain_ue));
    end

    // planted single error: corrected on the frame read and written back
    random_gains();
    begin
      gain_code_t clean;
      int ce_before;
      clean = u_fe.u_gain_table.u_ram.g_word[1].u_word.word_r;
      @(negedge clk);
      u_fe.u_gain_table.u_ram.g_word[1].u_word.word_r = clean ^ (gain_code_t'(1) << 77);
      ce_before = n_gain_ce;
      configure(16, 0, 13);
      c0   = cyc + 2;
      tags = {1, 2};
      plan_frames(c0, 16, tags);
      wait_cycle(c0 + 40);
      if (u_fe.u_gain_table.u_ram.g_word[1].u_word.word_r !== ref_code(gain_eff[1])) fail("corrected word not written back");
      if (n_gain_ce - ce_before != 1) fail($sformatf("%0d corrections", n_gain_ce - ce_before));
      if (n_gain_ue != 0) fail("single error reported as uncorrectable");
      stop_run(200);

      // planted double error in data: flagged and used as read
      clean = u_fe.u_gain_table.u_ram.g_word[2].u_word.word_r;
      @(negedge clk);
      u_fe.u_gain_table.u_ram.g_word[2].u_word.word_r = clean ^ (gain_code_t'(1) << 20) ^ (gain_code_t'(1) << 100);
      gain_eff[2] = gain_eff[2] ^ (gain_word_t'(1) << 20) ^ (gain_word_t'(1) << 100);
      configure(16, 0, 13);
      c0   = cyc + 2;
      tags = {3};
      plan_frames(c0, 16, tags);
      wait_cycle(c0 + 20);
      if (n_gain_ue == 0) fail("double error not flagged");
      if (u_fe.u_gain_table.u_ram.g_word[2].u_word.word_r !== (clean ^ (gain_code_t'(1) << 20) ^ (gain_code_t'(1) << 100)))
        fail("uncorrectable word rewritten");
      stop_run(200);
      random_gains();

      // planted single error in a check bit: found by the scrub without frames
      clean = u_fe.u_gain_table.u_ram.g_word[3].u_word.word_r;
      @(negedge clk);
      u_fe.u_gain_table.u_ram.g_word[3].u_word.word_r = clean ^ (gain_code_t'(1) << (GAIN_WORD_W + 4));
      ce_before = n_gain_ce;
      wait_cycle(cyc + 4 * 256 + 10);
      if (u_fe.u_gain_table.u_ram.g_word[3].u_word.word_r !== ref_code(gain_eff[3])) fail("scrub did not correct");
      if (n_gain_ce - ce_before != 1) fail("scrub correction not reported once");
    end

    // SOFT RESET
    // alone in CONFIG, then in ARMED, where a strobe at the pins in the soft-reset cycle is
    // the first one classified after it and starts the array
    stop_run(10);
    set_links(7);
    soft_plan[cyc+3] = 1;
    wait_cycle(cyc + 8);
    if (state != SEQ_CONFIG) fail("soft reset left CONFIG");
    configure(32, 1, 20);
    c0 = cyc + 6;
    soft_plan[c0] = 1;
    strobe_plan[c0-1] = 0;  // classified in the soft-reset cycle, lost uncounted
    strobe_plan[c0] = 90;
    plan_frames(c0 + 32, 32, '{91, 92});
    reads_before = n_reads;
    c1 = n_dropped;
    wait_cycle(c0 + 4 * 32);
    if (n_dropped != c1) fail("strobe of the soft-reset cycle counted");
    if (n_reads - reads_before != 3) fail("frames after a soft reset in ARMED not all read");
    if (!tok_seen.exists(90) || tok_seen[90].flags.tag_gap) fail("first frame after soft reset");

    // mid-traffic at II 16 with six periods to egress: seven frames in flight are dropped
    stop_run(400);
    configure(16, 6, 13);
    c0   = cyc + 4;
    tags = {};
    for (int n = 0; n < 10; n++) tags.push_back(20 + n);
    plan_frames(c0, 16, tags);
    soft_plan[c0+9*16+7] = 1;
    // first-cycle access: strobe at the pins in the soft-reset cycle, then a run at II 16
    tags = {};
    for (int n = 0; n < 12; n++) tags.push_back(40 + n);
    plan_frames(c0 + 9 * 16 + 7, 16, tags);
    reads_before = n_reads;
    wait_cycle(c0 + 9 * 16 + 8);
    if (state != SEQ_ARMED) fail("soft reset in RUN did not go to ARMED");
    if (n_reads - reads_before != 3) fail("frames read before the soft reset");
    wait_cycle(c0 + 9 * 16 + 7 + 20 * 16);
    if (n_reads - reads_before != 15) fail($sformatf("%0d frames read", n_reads - reads_before));
    if (tok_seen.exists(29) || tok_seen.exists(26)) fail("frame in flight read after soft reset");

    // in DRAIN and in STOPPING; strobe 60 is off-phase, 61 relocks and 99 drains again
    c0 = cyc + 3;
    plan_frames(c0, 16, '{60, 61, 62});
    strobe_plan[c0+2*16+7] = 99;
    soft_plan[c0+2*16+12]  = 1;
    wait_cycle(c0 + 2 * 16 + 11);
    if (state != SEQ_DRAIN) fail("no DRAIN before the soft reset");
    wait_cycle(c0 + 2 * 16 + 14);
    if (state != SEQ_ARMED) fail("soft reset in DRAIN did not go to ARMED");
    c0 = cyc + 3;
    plan_frames(c0, 16, '{70, 71, 72, 73, 74});
    wait_cycle(c0 + 4 * 16 + 2);
    @(negedge clk);
    cfg.run_req <= 1'b0;
    wait_state(SEQ_STOPPING, 3);
    soft_plan[cyc+2] = 1;
    wait_cycle(cyc + 4);
    if (state != SEQ_CONFIG) fail("soft reset in STOPPING did not go to CONFIG");
    if (n_soft != 5 || n_soft_first != 2)
      fail($sformatf("%0d soft resets, %0d first-cycle starts", n_soft, n_soft_first));

    wait_cycle(cyc + 5);
    if (n_reads_ecc == 0) fail("no token carried the ECC flag");
    if (n_quick_relock != 1) fail("no relock in the first ARMED cycle");
    if (n_starts != 15) fail($sformatf("%0d starts", n_starts));

    // soft reset in RUN with half of a frame presented on the links
    set_links(6);
    configure(16, 0, 13);
    c0 = cyc + 3;
    plan_frames(c0, 16, '{80, 81, 82});
    soft_plan[c0+16+5] = 1;
    c1 = n_edge;
    wait_cycle(c0 + 3 * 16 + 20);
    if (n_edge - c1 != (4 + 2 + 4) * IN_LINKS)
      fail($sformatf("%0d link words around the soft reset", n_edge - c1));
    stop_run(200);

    // soft reset in the cycle before the read cycle of frame 121, which must be lost with the
    // frame after it
    configure(16, 1, 13);
    c0 = cyc + 3;
    plan_frames(c0, 16, '{120, 121, 122});
    wait_cycle(c0 + 16 + 4);
    c1 = -1;
    foreach (frames[i]) if (frames[i].valid && frames[i].tag == tag_t'(121)) c1 = frames[i].rd_cycle;
    if (c1 < 0) fail("frame 121 not accepted");
    else begin
      soft_plan[c1-1] = 1;
      wait_cycle(c1 + 3 * 16);
      if (state != SEQ_ARMED) fail("soft reset before a read cycle did not go to ARMED");
      if (!tok_seen.exists(120)) fail("frame before the soft reset not read");
      if (tok_seen.exists(121) || tok_seen.exists(122))
        fail("frame read after a soft reset in the cycle before its read");
    end
    stop_run(200);

    // soft reset in each cycle around an expected strobe, with the strobe and without it: the
    // strobe at the pins in cycle S+d is classified in cycle S+d+1
    for (int present = 0; present < 2; present++) begin
      for (int d = -2; d <= 1; d++) begin
        int missing_before;
        int dropped_before;
        configure(16, 0, 13);
        c0 = cyc + 3;
        plan_frames(c0, 16, '{130, 131, present ? 132 : -1, 133, 134});
        soft_plan[c0+2*16-d] = 1;
        missing_before = n_missing;
        dropped_before = n_dropped;
        wait_cycle(c0 + 2 * 16 + 6);
        if (n_missing - missing_before != int'(!present && d == -2))
          fail($sformatf("soft reset at d %0d: %0d missing slots", d, n_missing - missing_before));
        if (n_dropped != dropped_before)
          fail($sformatf("soft reset at d %0d: %0d strobes dropped", d, n_dropped - dropped_before));
        wait_cycle(c0 + 5 * 16 + 40);
        stop_run(200);
      end
    end

    // LINK SETTINGS
    // every pair on every link at II 16 and II 64
    random_gains();
    foreach (sweep_ii[i]) begin
      for (int n = 0; n < PAIRS; n++) begin
        int ii;
        ii = sweep_ii[i];
        set_links(n);
        configure(ii, 0, ii - 3);
        c0 = cyc + 3;
        plan_frames(c0, ii, '{110 + n, 111 + n, 112 + n});
        wait_cycle(c0 + 3 * ii + 20);
        stop_run(200);
      end
    end

    // golden frames through the links, one in an empty slot and one displacing a strobe
    for (int k = 0; k < FE_WORDS; k++) begin
      for (int j = 0; j < FE_CELLS; j++) golden_tab[k][j*CELL_W+:CELL_W] = CELL_W'($urandom);
    end
    set_links(5);
    configure(16, 1, 13);
    c0 = cyc + 4;
    plan_frames(c0, 16, '{30, 31, -1, 32, 33, 34});
    take_plan[c0+2*16+1] = 1;
    take_plan[c0+4*16+1] = 1;
    wait_cycle(c0 + 8 * 16);
    if (n_golden != 2 || n_displaced != 1)
      fail($sformatf("%0d golden slots, %0d displaced", n_golden, n_displaced));
    stop_run(200);

    // reset alone in the middle of a frame, a strobe at the pins in its first cycle, and a
    // clean start afterwards
    set_links(4);
    configure(16, 0, 13);
    c0 = cyc + 3;
    plan_frames(c0, 16, '{50, 51, 52});
    strobe_plan[c0+2*16+9] = 53;
    hard_reset(c0 + 2 * 16 + 6, 3);
    wait_state(SEQ_ARMED, MEM_DEPTH + 20);
    if (n_dropped == 0) fail("no strobe dropped after the reset");
    random_gains();
    c0 = cyc + 3;
    plan_frames(c0, 16, '{60, 61, 62});
    wait_cycle(c0 + 3 * 16 + 20);
    stop_run(200);

    // summary
    wait_cycle(cyc + 5);
    $display("frames accepted %0d, tokens read %0d (invalid %0d, ecc %0d), link words %0d",
             n_accept, n_reads, n_reads_invalid, n_reads_ecc, n_edge);
    $display("golden slots %0d, displaced %0d", n_golden, n_displaced);
    $display("missing %0d, tag gaps %0d, off-phase %0d, in-frame %0d, dropped %0d, stops %0d",
             n_missing, n_gap, n_offphase, n_inframe, n_dropped, n_stop);
    $display("soft resets %0d, starts in the first cycle after one %0d, starts %0d", n_soft,
             n_soft_first, n_starts);
    $display("maintenance slots: %0d zeroing, %0d running, %0d stopped", m_zero, n_slots_run,
             n_slots_stopped);
    if (n_slots_run == 0 || n_slots_stopped == 0) fail("no running or no stopped slot");
    if (n_base_bank1 == 0) fail("no running cycle with the bank 1 base");
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_fe_seq failed");
    end
  end

  initial begin
    #(TIMEOUT * 10);
    $display("FAIL: time-out");
    $fatal(1, "tb_fe_seq time-out");
  end

endmodule
