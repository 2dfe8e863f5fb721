// ============================================================================
// kx_func.vh : Kalix-LP shared folds, count advance and pointer order
// ============================================================================
//
// Included inside a module body. The including module declares SET_W,
// FTQ_DEPTH and FTQ_PTR_W before this file.

// ----------------------------------------------------------------------------
// Set index fold of branch PC bits 38:2 (pc argument holds bits 38:1)
// ----------------------------------------------------------------------------
function automatic [SET_W-1:0] kx_fold_set;
  input [`KX_PC_W-1:0] pc;
  integer bit_index;
  begin
    kx_fold_set = {SET_W{1'b0}};
    for (bit_index = `KX_SET_PC_LSB; bit_index <= `KX_PC_MSB; bit_index = bit_index + 1) begin
      kx_fold_set[(bit_index - `KX_SET_PC_LSB) % SET_W] =
          kx_fold_set[(bit_index - `KX_SET_PC_LSB) % SET_W] ^ pc[bit_index - `KX_PC_LSB];
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Tag fold of branch PC bits 38:8
// ----------------------------------------------------------------------------
function automatic [`KX_TAG_W-1:0] kx_fold_tag;
  input [`KX_PC_W-1:0] pc;
  integer bit_index;
  begin
    kx_fold_tag = {`KX_TAG_W{1'b0}};
    for (bit_index = `KX_TAG_PC_LSB; bit_index <= `KX_PC_MSB; bit_index = bit_index + 1) begin
      kx_fold_tag[(bit_index - `KX_TAG_PC_LSB) % `KX_TAG_W] =
          kx_fold_tag[(bit_index - `KX_TAG_PC_LSB) % `KX_TAG_W] ^ pc[bit_index - `KX_PC_LSB];
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Count advance
// ----------------------------------------------------------------------------
function automatic [`KX_CNT_W-1:0] kx_adv;
  input [`KX_CNT_W-1:0] count;
  input taken;
  begin
    if (!taken) begin
      kx_adv = {`KX_CNT_W{1'b0}};
    end else if (count == `KX_CNT_MAX) begin
      kx_adv = `KX_CNT_MAX;
    end else begin
      kx_adv = count + 1'b1;
    end
  end
endfunction

// ----------------------------------------------------------------------------
// FTQ pointer order
// ----------------------------------------------------------------------------
// A pointer is a wrap bit above an index below FTQ_DEPTH. Its linear
// position is index + FTQ_DEPTH * wrap, taken modulo 2 * FTQ_DEPTH.
function automatic [FTQ_PTR_W-1:0] kx_ptr_lin;
  input [FTQ_PTR_W-1:0] ptr;
  begin
    kx_ptr_lin = ptr[FTQ_PTR_W-1] ? ({1'b0, ptr[FTQ_PTR_W-2:0]} + FTQ_DEPTH)
                                  : {1'b0, ptr[FTQ_PTR_W-2:0]};
  end
endfunction

// Pointer order on pointers with an index below FTQ_DEPTH, the only ones
// that reach the ports, computed without the adder of the linear position
function automatic kx_point_younger;
  input [FTQ_PTR_W-1:0] ptr_a;
  input slot_a;
  input [FTQ_PTR_W-1:0] ptr_b;
  input slot_b;
  reg [FTQ_PTR_W-2:0] index_a;
  reg [FTQ_PTR_W-2:0] index_b;
  begin
    index_a = ptr_a[FTQ_PTR_W-2:0];
    index_b = ptr_b[FTQ_PTR_W-2:0];
    if (ptr_a[FTQ_PTR_W-1] == ptr_b[FTQ_PTR_W-1]) begin
      kx_point_younger = (index_a > index_b) || ((index_a == index_b) && slot_a && !slot_b);
    end else begin
      kx_point_younger = (index_a <= index_b);
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Decoded flush match: whole threads, or one domain in both threads
// ----------------------------------------------------------------------------
function automatic kx_flush_hit;
  input [`KX_THREADS-1:0] flush_threads;
  input flush_dom_valid;
  input [`KX_DOM_W-1:0] flush_domain;
  input owner_thread;
  input [`KX_DOM_W-1:0] owner_domain;
  begin
    kx_flush_hit = flush_threads[owner_thread] ||
                   (flush_dom_valid && (owner_domain == flush_domain));
  end
endfunction
