// REGISTER OFFSETS
localparam logic [ApbAddrW-1:0] McRegId = 12'h000;
localparam logic [ApbAddrW-1:0] McRegConfig = 12'h004;
localparam logic [ApbAddrW-1:0] McRegCtrl = 12'h008;
localparam logic [ApbAddrW-1:0] McRegStatus = 12'h00C;
localparam logic [ApbAddrW-1:0] McRegBitDepth = 12'h010;
localparam logic [ApbAddrW-1:0] McRegPicWidth = 12'h014;
localparam logic [ApbAddrW-1:0] McRegPicHeight = 12'h018;
localparam logic [ApbAddrW-1:0] McRegIrqStatus = 12'h020;
localparam logic [ApbAddrW-1:0] McRegIrqEnable = 12'h024;
localparam logic [ApbAddrW-1:0] McRegFailId = 12'h028;
localparam logic [ApbAddrW-1:0] McRegCntCommands = 12'h030;
localparam logic [ApbAddrW-1:0] McRegCntBlocks = 12'h034;
localparam logic [ApbAddrW-1:0] McRegCntReadErrors = 12'h038;
localparam logic [ApbAddrW-1:0] McRegCntOutHeld = 12'h03C;
localparam logic [ApbAddrW-1:0] McRegCntFetchWait = 12'h040;
localparam logic [ApbAddrW-1:0] McRegCntClear = 12'h044;

localparam logic [ApbDataW-1:0] McIdValue = 32'h4D43_0100;
