// ============================================================================
// kx_record.vh : Undo record field offsets
// ============================================================================
//
// Included inside a module body. The including module declares ENTRY_W
// before this file. The FTQ pointer field is the last one, so a record is
// R_FTQ + FTQ_PTR_W bits wide.

localparam R_DOM = 0;
localparam R_FDIR = R_DOM + `KX_DOM_W;
localparam R_CONF = R_FDIR + 1;
localparam R_OVR = R_CONF + 1;
localparam R_MAIN = R_OVR + 1;
localparam R_LOOP = R_MAIN + 1;
localparam R_OLD = R_LOOP + 1;
localparam R_GEN = R_OLD + `KX_CNT_W;
localparam R_ENTRY = R_GEN + 1;
localparam R_SLOT = R_ENTRY + ENTRY_W;
localparam R_FTQ = R_SLOT + 1;
