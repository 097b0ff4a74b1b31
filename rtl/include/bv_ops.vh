// Operation codes of bv_ialu, bv_imul, bv_fdiv, bv_dot and bv_perm

// bv_ialu operations
// ADC, SBC, MADC and MSBC take the carry or borrow from v0 when VM is 0.
// MERGE selects vs1 or the scalar where v0 is set and vs2 elsewhere when VM is 0,
// and copies vs1 or the scalar to every body element when VM is 1 (vmv.v.*).
localparam [5:0] BV_IALU_ADD = 6'd0;
localparam [5:0] BV_IALU_SUB = 6'd1;
localparam [5:0] BV_IALU_RSUB = 6'd2;
localparam [5:0] BV_IALU_MINU = 6'd3;
localparam [5:0] BV_IALU_MIN = 6'd4;
localparam [5:0] BV_IALU_MAXU = 6'd5;
localparam [5:0] BV_IALU_MAX = 6'd6;
localparam [5:0] BV_IALU_AND = 6'd7;
localparam [5:0] BV_IALU_OR = 6'd8;
localparam [5:0] BV_IALU_XOR = 6'd9;
localparam [5:0] BV_IALU_ADC = 6'd10;
localparam [5:0] BV_IALU_MADC = 6'd11;
localparam [5:0] BV_IALU_SBC = 6'd12;
localparam [5:0] BV_IALU_MSBC = 6'd13;
localparam [5:0] BV_IALU_MERGE = 6'd14;
localparam [5:0] BV_IALU_SEQ = 6'd15;
localparam [5:0] BV_IALU_SNE = 6'd16;
localparam [5:0] BV_IALU_SLTU = 6'd17;
localparam [5:0] BV_IALU_SLT = 6'd18;
localparam [5:0] BV_IALU_SLEU = 6'd19;
localparam [5:0] BV_IALU_SLE = 6'd20;
localparam [5:0] BV_IALU_SGTU = 6'd21;
localparam [5:0] BV_IALU_SGT = 6'd22;
localparam [5:0] BV_IALU_SADDU = 6'd23;
localparam [5:0] BV_IALU_SADD = 6'd24;
localparam [5:0] BV_IALU_SSUBU = 6'd25;
localparam [5:0] BV_IALU_SSUB = 6'd26;
localparam [5:0] BV_IALU_SLL = 6'd27;
localparam [5:0] BV_IALU_SRL = 6'd28;
localparam [5:0] BV_IALU_SRA = 6'd29;
localparam [5:0] BV_IALU_SSRL = 6'd30;
localparam [5:0] BV_IALU_SSRA = 6'd31;
localparam [5:0] BV_IALU_NSRL = 6'd32;
localparam [5:0] BV_IALU_NSRA = 6'd33;
localparam [5:0] BV_IALU_NCLIPU = 6'd34;
localparam [5:0] BV_IALU_NCLIP = 6'd35;
localparam [5:0] BV_IALU_WADDU = 6'd36;
localparam [5:0] BV_IALU_WADD = 6'd37;
localparam [5:0] BV_IALU_WSUBU = 6'd38;
localparam [5:0] BV_IALU_WSUB = 6'd39;
localparam [5:0] BV_IALU_AADDU = 6'd40;
localparam [5:0] BV_IALU_AADD = 6'd41;
localparam [5:0] BV_IALU_ASUBU = 6'd42;
localparam [5:0] BV_IALU_ASUB = 6'd43;
localparam [5:0] BV_IALU_ZEXT2 = 6'd44;
localparam [5:0] BV_IALU_SEXT2 = 6'd45;
localparam [5:0] BV_IALU_ZEXT4 = 6'd46;
localparam [5:0] BV_IALU_SEXT4 = 6'd47;
localparam [5:0] BV_IALU_ZEXT8 = 6'd48;
localparam [5:0] BV_IALU_SEXT8 = 6'd49;
localparam [5:0] BV_IALU_MVNR = 6'd50;

// bv_imul operations
localparam [5:0] BV_IMUL_MUL = 6'd0;
localparam [5:0] BV_IMUL_MULH = 6'd1;
localparam [5:0] BV_IMUL_MULHU = 6'd2;
localparam [5:0] BV_IMUL_MULHSU = 6'd3;
localparam [5:0] BV_IMUL_MACC = 6'd4;
localparam [5:0] BV_IMUL_NMSAC = 6'd5;
localparam [5:0] BV_IMUL_MADD = 6'd6;
localparam [5:0] BV_IMUL_NMSUB = 6'd7;
localparam [5:0] BV_IMUL_WMULU = 6'd8;
localparam [5:0] BV_IMUL_WMUL = 6'd9;
localparam [5:0] BV_IMUL_WMULSU = 6'd10;
localparam [5:0] BV_IMUL_WMACCU = 6'd11;
localparam [5:0] BV_IMUL_WMACC = 6'd12;
localparam [5:0] BV_IMUL_WMACCSU = 6'd13;
localparam [5:0] BV_IMUL_WMACCUS = 6'd14;
localparam [5:0] BV_IMUL_SMUL = 6'd15;
localparam [5:0] BV_IMUL_DIVU = 6'd16;
localparam [5:0] BV_IMUL_DIV = 6'd17;
localparam [5:0] BV_IMUL_REMU = 6'd18;
localparam [5:0] BV_IMUL_REM = 6'd19;

// bv_fdiv operations
localparam [5:0] BV_FDIV_DIV = 6'd0;
localparam [5:0] BV_FDIV_RDIV = 6'd1;
localparam [5:0] BV_FDIV_SQRT = 6'd2;

// bv_dot operations
// DOT4 reads IEEE sources of width SEW (FP32 or FP16), DOT4_BF16 reads BF16 sources.
localparam [5:0] BV_DOT_TRV4 = 6'd0;
localparam [5:0] BV_DOT_DOT4 = 6'd1;
localparam [5:0] BV_DOT_DOT4_BF16 = 6'd2;

// bv_perm operations
// The F forms of the slides and scalar moves treat the scalar as a NaN-boxed FP value.
localparam [5:0] BV_PERM_SLIDEUP = 6'd0;
localparam [5:0] BV_PERM_SLIDEDOWN = 6'd1;
localparam [5:0] BV_PERM_SLIDE1UP = 6'd2;
localparam [5:0] BV_PERM_SLIDE1DOWN = 6'd3;
localparam [5:0] BV_PERM_FSLIDE1UP = 6'd4;
localparam [5:0] BV_PERM_FSLIDE1DOWN = 6'd5;
localparam [5:0] BV_PERM_RGATHER = 6'd6;
localparam [5:0] BV_PERM_RGATHEREI16 = 6'd7;
localparam [5:0] BV_PERM_COMPRESS = 6'd8;
localparam [5:0] BV_PERM_REDSUM = 6'd9;
localparam [5:0] BV_PERM_REDAND = 6'd10;
localparam [5:0] BV_PERM_REDOR = 6'd11;
localparam [5:0] BV_PERM_REDXOR = 6'd12;
localparam [5:0] BV_PERM_REDMINU = 6'd13;
localparam [5:0] BV_PERM_REDMIN = 6'd14;
localparam [5:0] BV_PERM_REDMAXU = 6'd15;
localparam [5:0] BV_PERM_REDMAX = 6'd16;
localparam [5:0] BV_PERM_WREDSUMU = 6'd17;
localparam [5:0] BV_PERM_WREDSUM = 6'd18;
localparam [5:0] BV_PERM_FREDUSUM = 6'd19;
localparam [5:0] BV_PERM_FREDOSUM = 6'd20;
localparam [5:0] BV_PERM_FREDMIN = 6'd21;
localparam [5:0] BV_PERM_FREDMAX = 6'd22;
localparam [5:0] BV_PERM_FWREDUSUM = 6'd23;
localparam [5:0] BV_PERM_FWREDOSUM = 6'd24;
localparam [5:0] BV_PERM_MANDN = 6'd25;
localparam [5:0] BV_PERM_MAND = 6'd26;
localparam [5:0] BV_PERM_MOR = 6'd27;
localparam [5:0] BV_PERM_MXOR = 6'd28;
localparam [5:0] BV_PERM_MORN = 6'd29;
localparam [5:0] BV_PERM_MNAND = 6'd30;
localparam [5:0] BV_PERM_MNOR = 6'd31;
localparam [5:0] BV_PERM_MXNOR = 6'd32;
localparam [5:0] BV_PERM_CPOP = 6'd33;
localparam [5:0] BV_PERM_FIRST = 6'd34;
localparam [5:0] BV_PERM_MSBF = 6'd35;
localparam [5:0] BV_PERM_MSIF = 6'd36;
localparam [5:0] BV_PERM_MSOF = 6'd37;
localparam [5:0] BV_PERM_IOTA = 6'd38;
localparam [5:0] BV_PERM_ID = 6'd39;
localparam [5:0] BV_PERM_MV_X_S = 6'd40;
localparam [5:0] BV_PERM_MV_S_X = 6'd41;
localparam [5:0] BV_PERM_FMV_F_S = 6'd42;
localparam [5:0] BV_PERM_FMV_S_F = 6'd43;

// Operand range kinds, used inside bv_disp only
localparam [2:0] BV_RANGE_GROUP = 3'd0;
localparam [2:0] BV_RANGE_PREFIX = 3'd1;
localparam [2:0] BV_RANGE_ALL = 3'd2;
localparam [2:0] BV_RANGE_WHOLE = 3'd3;
localparam [2:0] BV_RANGE_MASK = 3'd4;
localparam [2:0] BV_RANGE_ELEM0 = 3'd5;
localparam [2:0] BV_RANGE_MASKLS = 3'd6;
localparam [2:0] BV_RANGE_REG = 3'd7;
localparam integer BV_RANGE_W = 3;
localparam integer BV_DESC_U_W = 3;
localparam integer BV_DESC_EMUL_W = 5;
localparam integer BV_DESC_EWB_W = 3;
localparam integer BV_DESC_FIELDS_W = 4;
