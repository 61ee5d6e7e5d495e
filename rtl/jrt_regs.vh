// Register map, written by scripts/gen_regs.py from its table. Do not edit.
`ifndef JRT_REGS_VH
`define JRT_REGS_VH

// Context commands
`define JRT_CMD_ENABLE          32'd1
`define JRT_CMD_DRAIN           32'd2
`define JRT_CMD_RESET           32'd3

// Global registers
`define JRT_REG_ID              12'h000
`define JRT_REG_ESC_AGE_SETUP   12'h004
`define JRT_REG_IRQ_STATUS      12'h008
`define JRT_REG_IRQ_ENABLE      12'h00c
`define JRT_REG_MIN_SUM         12'h010
`define JRT_REG_CAP_SUM         12'h014
`define JRT_REG_FREE_SLOTS      12'h018
`define JRT_REG_FREE_MSHRS      12'h01c
`define JRT_REG_ESC_AGE_BOX     12'h020
`define JRT_REG_ESC_AGE_LEAF    12'h024
`define JRT_ID_VALUE            32'h4a525430
`define JRT_ESC_AGE_SETUP_RESET 10'd256
`define JRT_ESC_AGE_BOX_RESET   10'd271
`define JRT_ESC_AGE_LEAF_RESET  10'd280

// Context registers
`define JRT_REG_CTX_BASE        12'h100
`define JRT_REG_CTX_STRIDE      12'h040
`define JRT_CREG_CMD            6'h00
`define JRT_CREG_STATE          6'h04
`define JRT_CREG_EVENT          6'h08
`define JRT_CREG_ROOT_LO        6'h0c
`define JRT_CREG_ROOT_HI        6'h10
`define JRT_CREG_SPILL_LO       6'h14
`define JRT_CREG_SPILL_HI       6'h18
`define JRT_CREG_WEIGHT         6'h1c
`define JRT_CREG_SLOTS          6'h20
`define JRT_CREG_WAYMASK        6'h24
`define JRT_CREG_AXICAP         6'h28
`define JRT_CREG_ERR_INFO       6'h2c
`define JRT_CREG_ERR_ADDR_LO    6'h30
`define JRT_CREG_ERR_ADDR_HI    6'h34
`define JRT_CREG_IN_FLIGHT      6'h38
`define JRT_CREG_RSM_DROPS      6'h3c

// Context counters, four words per context in each block
`define JRT_NUM_CNT             8
`define JRT_REG_CNT0_BASE       12'h800
`define JRT_REG_CNT1_BASE       12'h900
`define JRT_REG_CNT_STRIDE      12'h010
`define JRT_CNT_RAYS_DONE       0
`define JRT_CNT_BOX_ISSUES      1
`define JRT_CNT_LEAF_ISSUES     2
`define JRT_CNT_ESCALATIONS     3
`define JRT_CNT_CACHE_MISSES    4
`define JRT_CNT_SPILLS          5
`define JRT_CNT_FILLS           6
`define JRT_CNT_ANYHITS         7

// Context occupancy
`define JRT_REG_OCC_BASE        12'ha00
`define JRT_REG_OCC_STRIDE      12'h010
`define JRT_OCC_MSHRS_HELD      4'h0
`define JRT_OCC_AXI_OUTSTANDING 4'h4

`endif
