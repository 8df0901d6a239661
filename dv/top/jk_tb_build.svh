// =============================================================================
// jk_tb_build.svh
// Build parameters and modes of the top-level testbenches
// =============================================================================

  // Build parameters, given as defines by each build's file list
`ifndef JK_TB_ENGINES
`define JK_TB_ENGINES 8
`endif
`ifndef JK_TB_CHANNELS
`define JK_TB_CHANNELS 16
`endif
`ifndef JK_TB_MAX_WIDTH
`define JK_TB_MAX_WIDTH 8192
`endif

  localparam int NUM_ENGINES = `JK_TB_ENGINES;
  localparam int NUM_CHANNELS = `JK_TB_CHANNELS;
  localparam int MAX_WIDTH = `JK_TB_MAX_WIDTH;

  // A statement that needs the internal monitors is written as
  // `JK_TB_MONITORED(statement) and is left out with JK_TB_PORTS_ONLY, so the
  // ports-only mode needs no stand-in for each routine of the system checks.
  // Every option that leads to such a statement is refused at the start of a
  // ports-only run.
`ifdef JK_TB_PORTS_ONLY
`define JK_TB_MONITORED(statement)
`else
`define JK_TB_MONITORED(statement) statement
`endif
