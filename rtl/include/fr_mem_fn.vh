// Memory list look-ups, evaluated at elaboration.
// The including module declares MEM_LIST and NUM_MEMS and includes fr_mem.vh first.

function integer fr_clog2;
  input integer value;
  integer v;
  begin
    v = value - 1;
    fr_clog2 = 0;
    while (v > 0) begin
      fr_clog2 = fr_clog2 + 1;
      v = v >> 1;
    end
  end
endfunction

function integer fr_ml_field;
  input integer mem;
  input integer lsb;
  input integer width;
  integer b;
  begin
    fr_ml_field = 0;
    for (b = width - 1; b >= 0; b = b - 1)
      fr_ml_field = fr_ml_field * 2 + MEM_LIST[FR_ML_ENTRY_W * mem + lsb + b];
  end
endfunction

function integer fr_ml_rows;
  input integer mem;
  fr_ml_rows = fr_ml_field(mem, FR_ML_ROWS_LSB, FR_ML_ROWS_W);
endfunction

function integer fr_ml_colb;
  input integer mem;
  fr_ml_colb = fr_ml_field(mem, FR_ML_COLB_LSB, FR_ML_COLB_W);
endfunction

function integer fr_ml_width;
  input integer mem;
  fr_ml_width = fr_ml_field(mem, FR_ML_WIDTH_LSB, FR_ML_WIDTH_W);
endfunction

function integer fr_ml_lat2;
  input integer mem;
  fr_ml_lat2 = fr_ml_field(mem, FR_ML_LAT2, 1);
endfunction

function integer fr_ml_group;
  input integer mem;
  fr_ml_group = fr_ml_field(mem, FR_ML_GROUP_LSB, FR_ML_GROUP_W);
endfunction

// position of a memory within its group, which is its step
function integer fr_ml_step;
  input integer mem;
  integer m;
  begin
    fr_ml_step = 0;
    for (m = 0; m < mem; m = m + 1)
      if (fr_ml_group(m) == fr_ml_group(mem))
        fr_ml_step = fr_ml_step + 1;
  end
endfunction

// memory tested by a group in a step, NUM_MEMS when the group is idle
function integer fr_ml_mem_at;
  input integer group;
  input integer step;
  integer m;
  begin
    fr_ml_mem_at = NUM_MEMS;
    for (m = 0; m < NUM_MEMS; m = m + 1)
      if (fr_ml_group(m) == group && fr_ml_step(m) == step)
        fr_ml_mem_at = m;
  end
endfunction

function integer fr_ml_num_steps;
  input integer unused;
  integer m;
  begin
    fr_ml_num_steps = 0;
    for (m = 0; m < NUM_MEMS; m = m + 1)
      if (fr_ml_step(m) + 1 > fr_ml_num_steps)
        fr_ml_num_steps = fr_ml_step(m) + 1;
  end
endfunction

// row count of a step: the largest over its memories
function integer fr_ml_step_rows;
  input integer step;
  integer m;
  begin
    fr_ml_step_rows = 0;
    for (m = 0; m < NUM_MEMS; m = m + 1)
      if (fr_ml_step(m) == step && fr_ml_rows(m) > fr_ml_step_rows)
        fr_ml_step_rows = fr_ml_rows(m);
  end
endfunction

// column address bits of a step: the largest over its memories
function integer fr_ml_step_colb;
  input integer step;
  integer m;
  begin
    fr_ml_step_colb = 0;
    for (m = 0; m < NUM_MEMS; m = m + 1)
      if (fr_ml_step(m) == step && fr_ml_colb(m) > fr_ml_step_colb)
        fr_ml_step_colb = fr_ml_colb(m);
  end
endfunction

// repair register of one collar
function integer fr_rep_row_w;
  input integer mem;
  fr_rep_row_w = fr_clog2(fr_ml_rows(mem));
endfunction

function integer fr_rep_col_w;
  input integer mem;
  fr_rep_col_w = fr_clog2(fr_ml_width(mem) + FR_SPARE_COLS);
endfunction

function integer fr_rep_len;
  input integer mem;
  input integer row_repair;
  fr_rep_len = 2 * (1 + fr_rep_col_w(mem)) + (row_repair != 0 ? 2 * (1 + fr_rep_row_w(mem)) : 0);
endfunction

// repair chain bits ahead of a memory's register, counted from the fuse output
function integer fr_rep_offset;
  input integer mem;
  input integer row_repair;
  integer m;
  begin
    fr_rep_offset = 0;
    for (m = 0; m < mem; m = m + 1)
      fr_rep_offset = fr_rep_offset + fr_rep_len(m, row_repair);
  end
endfunction
