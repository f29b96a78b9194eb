`ifndef DVL_DEFS_VH
`define DVL_DEFS_VH

// instruction mop field
`define DVL_MOP_UNIT 2'b00
`define DVL_MOP_IDXU 2'b01
`define DVL_MOP_STRIDE 2'b10
`define DVL_MOP_IDXO 2'b11

// lumop and sumop field
`define DVL_UMOP_UNIT 5'b00000
`define DVL_UMOP_WHOLE 5'b01000
`define DVL_UMOP_MASK 5'b01011
`define DVL_UMOP_FF 5'b10000

// width field
`define DVL_WIDTH_E8 3'b000
`define DVL_WIDTH_E16 3'b101
`define DVL_WIDTH_E32 3'b110
`define DVL_WIDTH_E64 3'b111

// decoded access mode
`define DVL_MODE_W 3
`define DVL_MODE_UNIT 3'd0
`define DVL_MODE_STRIDE 3'd1
`define DVL_MODE_IDXU 3'd2
`define DVL_MODE_IDXO 3'd3
`define DVL_MODE_WHOLE 3'd4
`define DVL_MODE_MASK 3'd5
`define DVL_MODE_FF 3'd6

// satp mode
`define DVL_SATP_BARE 4'd0
`define DVL_SATP_SV39 4'd8
`define DVL_SATP_SV48 4'd9

// privilege
`define DVL_PRIV_U 2'd0
`define DVL_PRIV_S 2'd1
`define DVL_PRIV_M 2'd3

// exception cause
`define DVL_CAUSE_W 5
`define DVL_CAUSE_LD_MISALIGN 5'd4
`define DVL_CAUSE_LD_ACCESS 5'd5
`define DVL_CAUSE_ST_MISALIGN 5'd6
`define DVL_CAUSE_ST_ACCESS 5'd7
`define DVL_CAUSE_LD_PAGE 5'd13
`define DVL_CAUSE_ST_PAGE 5'd15

// completion status
`define DVL_CPL_OK 2'd0
`define DVL_CPL_TRAP 2'd1
`define DVL_CPL_TRIM 2'd2

// walker response status
`define DVL_PTW_OK 2'd0
`define DVL_PTW_PAGE_FAULT 2'd1
`define DVL_PTW_ACCESS_FAULT 2'd2

// pte bits
`define DVL_PTE_V 0
`define DVL_PTE_R 1
`define DVL_PTE_W 2
`define DVL_PTE_X 3
`define DVL_PTE_U 4
`define DVL_PTE_G 5
`define DVL_PTE_A 6
`define DVL_PTE_D 7

// axi
`define DVL_AXI_RESP_OKAY 2'b00
`define DVL_AXI_RESP_EXOKAY 2'b01
`define DVL_AXI_RESP_SLVERR 2'b10
`define DVL_AXI_RESP_DECERR 2'b11
`define DVL_AXI_BURST_INCR 2'b01

// request kind, agen to tlb to trk and stb
`define DVL_REQ_W 2
`define DVL_REQ_LINE 2'd0
`define DVL_REQ_MISALIGN 2'd1
`define DVL_REQ_END 2'd2
`define DVL_REQ_PREFETCH 2'd3

// replay slot fill
`define DVL_FILL_W 2
`define DVL_FILL_LIVE 2'd0
`define DVL_FILL_FAULT 2'd1
`define DVL_FILL_DEAD 2'd2
`define DVL_FILL_END 2'd3

// fixed sizes
`define DVL_LINE_BYTES 64
`define DVL_LINE_OFS_W 6
`define DVL_PAGE_OFS_W 12
`define DVL_VPN_W 36
`define DVL_ASID_W 16
`define DVL_NATTR 8
`define DVL_APB_ADDR_W 12

// attribute table registers, one 16-byte block per region
`define DVL_ATTR_STRIDE 12'h010
`define DVL_ATTR_CTRL 12'h000
`define DVL_ATTR_BASE_LO 12'h004
`define DVL_ATTR_BASE_HI 12'h008
`define DVL_ATTR_CTRL_EN 0
`define DVL_ATTR_CTRL_NI 1
`define DVL_ATTR_CTRL_NOLOAD 2
`define DVL_ATTR_CTRL_NOSTORE 3
`define DVL_ATTR_CTRL_SIZE_LSB 8
`define DVL_ATTR_CTRL_SIZE_W 6

`endif
