package gxa_axi_mem_pkg;

  // FAULT KINDS, shared with the reference model
  localparam int FaultSlverr = 1;
  localparam int FaultDecerr = 2;
  localparam int FaultPoison = 3;
  localparam int FaultUnanswered = 4;
  localparam int FaultWriteSlverr = 5;
  localparam int FaultWriteDecerr = 6;

  // CONFIGURATION
  // Rates are in parts per million. Stall rates are in percent.
  typedef struct {
    int unsigned latency_min;     // cycles from AR to the first beat
    int unsigned latency_max;
    bit          out_of_order;    // answer any ready burst, same-ID order kept
    bit          interleave;      // switch bursts between beats
    int unsigned arready_stall;
    int unsigned rvalid_stall;
    int unsigned slverr_ppm;      // a beat
    int unsigned decerr_ppm;
    int unsigned poison_ppm;
    int unsigned unanswered_ppm;  // a burst
    int unsigned late_cycles;     // 0: an unanswered burst never answers
    int unsigned stray_ppm;       // a cycle
  } rd_cfg_t;

  typedef struct {
    int unsigned latency_min;  // cycles from the last W beat to B
    int unsigned latency_max;
    int unsigned awready_stall;
    int unsigned wready_stall;
    int unsigned bvalid_stall;
    int unsigned slverr_ppm;  // a burst
    int unsigned decerr_ppm;
  } wr_cfg_t;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
    int              kind;
  } fault_range_t;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
  } window_t;

  // LOGS
  typedef struct {
    int              port;
    int              id;
    longint unsigned addr;
    int              beats;
    longint unsigned issue_cycle;
    longint unsigned done_cycle;
    int              beats_taken;
    bit              unanswered;
    bit              done;
  } rd_log_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned cycle;
    bit              in_window;
  } wr_log_t;

  typedef struct {
    int              port;
    longint unsigned addr;
    int              kind;
  } fault_log_t;

  function automatic rd_cfg_t rd_cfg_default();
    rd_cfg_t cfg;
    cfg.latency_min = 1;
    cfg.latency_max = 1;
    cfg.out_of_order = 1'b0;
    cfg.interleave = 1'b0;
    cfg.arready_stall = 0;
    cfg.rvalid_stall = 0;
    cfg.slverr_ppm = 0;
    cfg.decerr_ppm = 0;
    cfg.poison_ppm = 0;
    cfg.unanswered_ppm = 0;
    cfg.late_cycles = 0;
    cfg.stray_ppm = 0;
    return cfg;
  endfunction

  function automatic wr_cfg_t wr_cfg_default();
    wr_cfg_t cfg;
    cfg.latency_min = 1;
    cfg.latency_max = 1;
    cfg.awready_stall = 0;
    cfg.wready_stall = 0;
    cfg.bvalid_stall = 0;
    cfg.slverr_ppm = 0;
    cfg.decerr_ppm = 0;
    return cfg;
  endfunction

endpackage
