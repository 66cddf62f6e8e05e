module rp_fe_driver
  import rp_pkg::*;
  import rp_scoreboard_pkg::*;
(
  input  logic             i_clk,
  input  longint           i_cycle,
  output logic [FE_W-1:0]  o_fe_cells,
  output logic             o_fe_strobe,
  output logic [TAG_W-1:0] o_fe_tag
);

  int unsigned state;
  logic [TAG_W-1:0] tag;
  int ii;
  longint next_slot;
  int frames;
  int skipped;
  int dropped;
  int fill = -1;  // every cell takes this value when not negative

  initial begin
    state = 1;
    o_fe_cells = '0;
    o_fe_strobe = 0;
    o_fe_tag = '0;
  end

  // Own generator, so that runs repeat with the seed whatever else draws numbers
  function automatic int unsigned draw();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic void setup(int unsigned seed, int period);
    state = seed == 0 ? 32'h1234_5678 : seed;
    void'(draw());
    tag = TAG_W'(draw());
    ii = period;
  endfunction

  function automatic void start_at(longint slot);
    next_slot = slot;
  endfunction

  function automatic void jump_tag(int amount);
    tag += TAG_W'(amount);
  endfunction

  task automatic wait_cycle(longint cycle);
    @(negedge i_clk);
    while (i_cycle < cycle) @(negedge i_clk);
    sb.check(i_cycle == cycle, $sformatf("driver reached cycle %0d late, at %0d", cycle, i_cycle));
  endtask

  function automatic void random_cells(output int cells[CELLS]);
    foreach (cells[i]) cells[i] = fill >= 0 ? fill : int'(draw() % (1 << CELL_W));
  endfunction

  function automatic logic [FE_W-1:0] word_of(int cells[CELLS], int k);
    logic [FE_W-1:0] word;
    for (int j = 0; j < FE_CELLS; j++) word[CELL_W*j+:CELL_W] = CELL_W'(cells[FE_CELLS*k+j]);
    return word;
  endfunction

  // Drives the words from the current negedge on; returns at the negedge of word 3
  task automatic drive_words(int cells[CELLS], logic [TAG_W-1:0] frame_tag, int restart_at = -1);
    int restarted[CELLS];
    int k = 0;
    int cycle = 0;

    random_cells(restarted);
    while (k < FE_WORDS) begin
      if (cycle == restart_at) begin
        cells = restarted;
        k = 0;
      end
      o_fe_strobe = k == 0;
      o_fe_tag = k == 0 ? frame_tag : TAG_W'(draw());
      o_fe_cells = word_of(cells, k);
      k++;
      cycle++;
      if (k < FE_WORDS) @(negedge i_clk);
    end
  endtask

  task automatic idle_after();
    @(negedge i_clk);
    o_fe_strobe = 0;
    o_fe_tag = TAG_W'(draw());
    o_fe_cells = {5{draw()}};
  endtask

  // FRAME KINDS
  task automatic frame(output rp_frame handle);
    int cells[CELLS];

    random_cells(cells);
    wait_cycle(next_slot);
    handle = sb.add_frame(tag, cells, i_cycle);
    drive_words(cells, tag);
    idle_after();
    tag++;
    frames++;
    next_slot += ii;
  endtask

  // Frames run in this one process, so the frame code is built once whatever the number of callers
  int requested;

  initial begin
    rp_frame handle;
    requested = 0;
    forever begin
      wait (requested > 0);
      while (requested > 0) begin
        frame(handle);
        requested--;
      end
    end
  end

  task automatic run(int count);
    requested = count;
    wait (requested == 0);
  endtask

  task automatic missing();
    next_slot += ii;
    skipped++;
  endtask

  // Off-phase: the whole frame one cycle ahead of its slot
  task automatic early();
    offphase(-1);
  endtask

  // Off-phase by OFFSET cycles, leaving the slot of the frame empty
  task automatic offphase(int offset);
    int cells[CELLS];

    random_cells(cells);
    wait_cycle(next_slot + offset);
    drive_words(cells, tag);
    idle_after();
    tag++;
    dropped++;
    next_slot += ii;
  endtask

  // A second strobe OFFSET cycles into an accepted frame restarts its words
  task automatic inframe(int offset);
    int cells[CELLS];
    rp_frame handle;

    random_cells(cells);
    wait_cycle(next_slot);
    handle = sb.add_frame(tag, cells, i_cycle);
    sb.set_invalid(handle);
    drive_words(cells, tag, offset);
    idle_after();
    tag++;
    frames++;
    dropped++;
    next_slot += ii;
  endtask

  // Strobes in COUNT consecutive cycles, for the states that accept none
  task automatic stray_strobes(longint cycle, int count);
    int cells[CELLS];

    wait_cycle(cycle);
    for (int i = 0; i < count; i++) begin
      if (i > 0) @(negedge i_clk);
      random_cells(cells);
      o_fe_strobe = 1;
      o_fe_tag = tag;
      o_fe_cells = word_of(cells, 0);
      dropped++;
    end
    idle_after();
  endtask

endmodule
