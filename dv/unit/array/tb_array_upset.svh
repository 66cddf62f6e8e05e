// RESPONSE REGISTER UPSETS
// One copy of a done and refused register is overwritten for one cycle, in the array or in
// the addressed tile, while a response is held and while none is. The voted answer must be
// exactly the one the command is due, and the disagreement must reach o_tmr_mismatch, which
// the array registers, in the next cycle.
typedef struct {
  int         cycle;
  int         tile;  // -1 for the array register
  int         copy;
  logic [1:0] value;  // {done, refused}
} resp_upset_t;

resp_upset_t resp_upsets[$];
int          upset_tile;
int          upset_copy;
logic [1:0]  upset_value;
int          upsets_done = 0;
event        tile_upset;

for (genvar r = 0; r < ROWS; r++) begin : g_upset_row
  for (genvar c = 0; c < COLS; c++) begin : g_upset_col
    always @(tile_upset) begin
      if (upset_tile == r * COLS + c) begin
        case (upset_copy)
          0: u_dut.g_row[r].g_col[c].u_tile.u_mem.u_resp.copy0_r = upset_value;
          1: u_dut.g_row[r].g_col[c].u_tile.u_mem.u_resp.copy1_r = upset_value;
          default: u_dut.g_row[r].g_col[c].u_tile.u_mem.u_resp.copy2_r = upset_value;
        endcase
      end
    end
  end
end

// Commands in flight are known only once issued, so the upsets are planned from the queue.
// A tile holds its response one cycle before the array does.
task automatic plan_upsets(input int now);
  foreach (pending[i]) begin
    if (pending[i].cycle != now) continue;
    // The write of the first run waits for the slot of its first reserved step
    if (now == START_CYCLE + RUN_WRITE_REL) begin
      resp_upsets.push_back('{START_CYCLE + II + 1 + MEM_LAT - 1, -1, 0, 2'b01});
      resp_upsets.push_back('{START_CYCLE + II + 1 + MEM_LAT - 2, pending[i].tile, 1, 2'b01});
    end
    if (now == SWEEP_CYCLE + 2 * SWEEP_SPACING) begin
      resp_upsets.push_back('{now + MEM_LAT, -1, 1, 2'b01});
    end
    if (now == SWEEP_CYCLE + 4 * SWEEP_SPACING) begin
      resp_upsets.push_back('{now + MEM_LAT - 1, pending[i].tile, 2, 2'b01});
    end
  end
  if (now == SWEEP_CYCLE + 6 * SWEEP_SPACING + 1) begin
    resp_upsets.push_back('{now, -1, 2, 2'b11});
    resp_upsets.push_back('{now + 1, 9, 0, 2'b11});
    resp_upsets.push_back('{now + 2, 3, 1, 2'b10});
    resp_upsets.push_back('{now + 3, -1, 0, 2'b01});
  end
endtask

task automatic apply_upsets(input int now);
  foreach (resp_upsets[i]) begin
    if (resp_upsets[i].cycle != now) continue;
    upsets_done++;
    if (resp_upsets[i].tile < 0) begin
      case (resp_upsets[i].copy)
        0: u_dut.u_resp.copy0_r = resp_upsets[i].value;
        1: u_dut.u_resp.copy1_r = resp_upsets[i].value;
        default: u_dut.u_resp.copy2_r = resp_upsets[i].value;
      endcase
    end else begin
      upset_tile  = resp_upsets[i].tile;
      upset_copy  = resp_upsets[i].copy;
      upset_value = resp_upsets[i].value;
      ->tile_upset;
    end
  end
endtask

// The array registers the mismatch of its own copies one cycle after the upset. A tile
// registers its own mismatch before the array ORs it in, so a tile upset shows a cycle later.
function automatic bit mismatch_due(input int now);
  foreach (resp_upsets[i]) begin
    if (resp_upsets[i].cycle == now - ((resp_upsets[i].tile < 0) ? 1 : 2)) return 1'b1;
  end
  return 1'b0;
endfunction
