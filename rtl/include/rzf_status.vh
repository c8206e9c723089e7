// Completion status codes and fault classes

// Each including module uses only some of these.
/* verilator lint_off UNUSEDPARAM */

localparam RZF_STATUS_W = 8;
localparam [7:0] RZF_ST_OK = 8'h00;
localparam [7:0] RZF_ST_DESC_ERROR = 8'h01;
localparam [7:0] RZF_ST_READ_ERROR = 8'h02;
localparam [7:0] RZF_ST_WRITE_ERROR = 8'h03;
localparam [7:0] RZF_ST_UNCORRECTABLE = 8'h04;
localparam [7:0] RZF_ST_TIMEOUT = 8'h05;
localparam [7:0] RZF_ST_FATAL = 8'h06;

// Completion record word 0 flags
localparam RZF_CPL_NAN_BIT = 8;
localparam RZF_CPL_MASKED_BIT = 9;
localparam RZF_CPL_OVERFLOW_BIT = 10;
localparam RZF_CPL_RECOVERED_BIT = 11;
localparam RZF_CPL_CORRECTED_BIT = 12;

// Fault-collector classes
localparam RZF_FCLASS_W = 4;
localparam [3:0] RZF_FC_NONE = 4'd0;
localparam [3:0] RZF_FC_ECC_CORRECTED = 4'd1;
localparam [3:0] RZF_FC_SCORE_CHECKSUM = 4'd2;
localparam [3:0] RZF_FC_OUT_CHECKSUM = 4'd3;
localparam [3:0] RZF_FC_LOCKSTEP = 4'd4;
localparam [3:0] RZF_FC_DEADLINE = 4'd5;
localparam [3:0] RZF_FC_REFETCH = 4'd6;
localparam [3:0] RZF_FC_UNCORRECTABLE = 4'd7;
localparam [3:0] RZF_FC_SELFTEST = 4'd8;
localparam [3:0] RZF_FC_RESTART_LIMIT = 4'd9;
localparam [3:0] RZF_FC_REDRAIN_LIMIT = 4'd10;
localparam [3:0] RZF_FC_FATAL = 4'd15;
/* verilator lint_on UNUSEDPARAM */
