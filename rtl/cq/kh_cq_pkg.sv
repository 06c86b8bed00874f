// Types shared by the completion queue blocks.
package kh_cq_pkg;
  import kh_pkg::*;

  localparam int unsigned CQ_NUM_ENTRY = 32;  // one per memory write the port allows
  localparam int unsigned CQ_ENTRY_W = $clog2(CQ_NUM_ENTRY);
  localparam int unsigned CQ_BASE_W = VA_W - 5;  // address in 32-byte records
  localparam int unsigned CQ_MAX_LOG2 = 16;
  localparam int unsigned CQ_SPACE_W = CQ_MAX_LOG2 + 1;
  localparam int unsigned CQ_RECORD_BITS = 256;

  // Per-VI words, one RAM each (kh_cq_ctx)
  typedef struct packed {
    logic [4:0]           log2;
    logic [CQ_BASE_W-1:0] base;
    logic [ASID_W-1:0]    asid;
  } kh_cq_ctx_word_t;

  typedef struct packed {
    logic [4:0]  log2;
    logic [31:0] head;
  } kh_cq_head_word_t;

  // ECC RAM codes
  localparam logic [7:0] CQ_RAM_CTX = ECC_RAM_CQ_CTX;  // context copy
  localparam logic [7:0] CQ_RAM_HEAD = ECC_RAM_CQ_CTX + 8'd1;  // CQ_HEAD, register copy
  localparam logic [7:0] CQ_RAM_HEAD_RSV = ECC_RAM_CQ_CTX + 8'd2;  // CQ_HEAD, reservation copy
  localparam logic [7:0] CQ_RAM_TAIL = ECC_RAM_CQ_CTX + 8'd3;  // CQ_TAIL
  localparam logic [7:0] CQ_RAM_INDEX = ECC_RAM_CQ_CTX + 8'd4;  // next record index
  localparam logic [7:0] CQ_RAM_RSV = ECC_RAM_CQ_CTX + 8'd5;  // reservation count

  // Record write, kept until its B response
  typedef struct packed {
    logic [63:0]          cookie;
    logic [31:0]          desc_index;
    logic [7:0]           opcode;
    kh_status_e           status;
    logic                 phase;
    logic [LEN_W-1:0]     len;
    logic [CQ_BASE_W-1:0] addr;
    logic [ASID_W-1:0]    asid;
  } kh_cq_write_t;

  // Page-faulted record waiting for its backoff
  typedef struct packed {
    logic [CQ_ENTRY_W-1:0] entry;
    logic [TIME_W-1:0]     due;
  } kh_cq_retry_t;

  // The address and ASID travel on AW, not in the record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CQ_RECORD_BITS-1:0] cq_image(input kh_cq_write_t write);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CQ_RECORD_BITS-1:0] image;
    image = '0;
    image[0+:64] = write.cookie;
    image[64+:32] = write.desc_index;
    image[96+:8] = write.opcode;
    image[104+:8] = write.status;
    image[112] = write.phase;
    image[128+:32] = write.len;
    return image;
  endfunction

endpackage
