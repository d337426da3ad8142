// Register map
#pragma once
#include <cstdint>

namespace tb::reg {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kCaps = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kPools = 0x014;

constexpr uint32_t kCfg = 0x00;
constexpr uint32_t kCfgClamp = 0x04;
constexpr uint32_t kCfgCommit = 0x08;
constexpr uint32_t kCfgStatus = 0x0C;
constexpr uint32_t kCfgActive = 0x10;
constexpr uint32_t kCfgActClamp = 0x14;
constexpr uint32_t kWeight = 0x18;
constexpr uint32_t kRate = 0x1C;
constexpr uint32_t kSmpCeil = 0x20;
constexpr uint32_t kEgrRsv = 0x24;
constexpr uint32_t kRingBaseLo = 0x28;
constexpr uint32_t kRingBaseHi = 0x2C;
constexpr uint32_t kRingSize = 0x30;
constexpr uint32_t kRingProd = 0x34;
constexpr uint32_t kRingCons = 0x38;
constexpr uint32_t kAxiLimit = 0x3C;
constexpr uint32_t kCtxCmd = 0x40;
constexpr uint32_t kCtxState = 0x44;
constexpr uint32_t kFault = 0x48;
constexpr uint32_t kEvent = 0x4C;
constexpr uint32_t kEventEn = 0x50;
constexpr uint32_t kStatVec = 0x54;
constexpr uint32_t kStatBlk = 0x58;
constexpr uint32_t kStatDrop = 0x5C;
constexpr uint32_t kStatProto = 0x60;
constexpr uint32_t kStatQr = 0x64;
constexpr uint32_t kStatClr = 0x68;
constexpr uint32_t kAprCeil = 0x6C;
constexpr uint32_t kStatAprDrop = 0x70;
constexpr uint32_t kStatAprLen = 0x74;

constexpr uint32_t ctx(int c, uint32_t offset) { return 0x100 + 0x80 * uint32_t(c) + offset; }

constexpr uint32_t kCmdEnable = 1;
constexpr uint32_t kCmdDrain = 2;
constexpr uint32_t kCmdReset = 4;

constexpr uint32_t kEvtFault = 1;
constexpr uint32_t kEvtResetDone = 2;
constexpr uint32_t kEvtDrainDone = 4;
constexpr uint32_t kEvtCfgErr = 8;
constexpr uint32_t kEvtCfgBusy = 16;
constexpr uint32_t kEvtRsvErr = 32;
constexpr uint32_t kEvtRateErr = 64;
constexpr uint32_t kEvtAll = 0x7F;

constexpr uint32_t kFaultAxi = 1;
constexpr uint32_t kFaultDesc = 2;
constexpr uint32_t kFaultRing = 4;
constexpr uint32_t kFaultLen = 8;
constexpr uint32_t kFaultApri = 16;

constexpr uint32_t kCapsApri = 1u << 31;

// RATE: sum of 2 COMMIT + 3 over committed contexts, and the least ceiling above COMMIT
constexpr uint32_t kRateTermSumMax = 512;
constexpr uint32_t kRateCeilMargin = 2;

enum State { kDisabled = 0, kRunning = 1, kDraining = 2, kResetting = 3, kFaulted = 4 };

constexpr uint32_t kIdValue = 0x4A4D4401;

}  // namespace tb::reg
