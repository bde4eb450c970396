// =============================================================================
// tqm_const.h : constellation constants
// =============================================================================
#pragma once

#include <cstdint>

namespace tqm {

struct Constellation {
    int code;
    int order;
    int levels;          // per axis
    int es;              // mean of mag2 over the points
    int64_t es_q18;      // Es x 2^18
    int64_t r2_q18;      // CMA modulus x 2^18
    int soft_shift;
    int corner;          // cross corner: |I| >= corner and |Q| >= corner removed, 0 for square
    int64_t dfe_radius;  // K_q, largest point radius in DFE line units
};

constexpr Constellation kConstellations[5] = {
    {0, 16,  4,  10,  2621440,  3460301,  3, 0, 68},
    {1, 32,  6,  20,  5242880,  6868173,  4, 5, 93},
    {2, 64,  8,  42,  11010048, 15204352, 4, 0, 158},
    {3, 128, 12, 82,  21495808, 28861415, 5, 9, 209},
    {4, 256, 16, 170, 44564480, 62180557, 5, 0, 339},
};

inline const Constellation &constellation(int code)
{
    return kConstellations[code < 0 || code > 4 ? 4 : code];
}

inline const Constellation &constellation_of(int order)
{
    for (const Constellation &mode : kConstellations)
        if (mode.order == order)
            return mode;
    return kConstellations[4];
}

}  // namespace tqm

// =============================================================================
// Acquisition and recovery rules
// =============================================================================
// Every threshold, gain, dwell and step of the sequencer and the recovery
// blocks is set here, so that a change of the rules touches this file only.
namespace rules {

// -----------------------------------------------------------------------------
// Sequencer
// -----------------------------------------------------------------------------
constexpr int64_t kTimeoutUnit       = 256;      // symbols per track_timeout
constexpr int64_t kHandOverTime      = 2048;     // ACQUIRE symbols before TRACK
constexpr int64_t kHandOverMargin    = 768;      // 3 dB below lock_mer
constexpr int64_t kFineAcquire       = 2048;     // ACQUIRE symbols before the fine step
constexpr int64_t kFineTrack         = 3000;     // TRACK symbols before the fine step
constexpr int64_t kFineStepAdd       = 1;        // added to every step shift
constexpr int64_t kWarmHold          = 512;      // WARM symbols of EQ_HOLD and CAR_FD
constexpr int64_t kWarmSettle        = 1536;     // WARM symbols before a lock
constexpr int64_t kWarmFail          = 2560;     // WARM symbols before a window can fail it

// TRACK symbols before a window can fail it, per constellation code
constexpr int64_t kTrackFail[5]      = {3072, 3072, 3072, 3072, 4096};

constexpr int64_t kDivergeRun        = 256;      // symbols of a divergence run
constexpr int64_t kTapEnergyHigh     = 16384;
constexpr int64_t kTapEnergyLow      = 256;
constexpr int64_t kCmaCostHigh       = 16384;
constexpr int64_t kDivMax            = 511;      // 9-bit div field
constexpr int64_t kFrozenMax         = 4095;     // 12-bit frozen field
constexpr int64_t kTimerMax          = 0xFFFFFF; // 24-bit timer field

// -----------------------------------------------------------------------------
// Frequency detector
// -----------------------------------------------------------------------------
constexpr int64_t kFdFreqShift       = 4;        // F average
constexpr int64_t kFdCohShift        = 10;       // C average
constexpr int64_t kFdPowerShift      = 6;        // P average
constexpr int64_t kFdLockCount       = 1024;
constexpr int64_t kFdPowerReset      = (int64_t)1 << 24;
constexpr int64_t kFdGainReset       = 32268;
constexpr int64_t kFdShiftReset      = 15;

// Frequency aid shift a_f, 0 where the detector takes no part in acquisition,
// and the coherence factor that ends the aid
constexpr int kFdAidShift[5]         = {10, 0, 10, 0, 11};
constexpr int64_t kFdAidEnd          = 1;

// Ring radius T_f, gain g_f and lock threshold K_f per constellation code
constexpr int64_t kFdRing[5]         = {23488102, 25165824, 26364197, 25779625, 27830441};
constexpr int64_t kFdGain[5]         = {62, 251, 97, 598, 121};
constexpr int64_t kFdLock[5]         = {171993, 42469, 109629, 17858, 88413};

// round(2^15 / sqrt((1 + (f + 1/2) / 16) 2^h)), rows h = 0 and 1
constexpr int64_t kRsq[32] = {
    32268, 31332, 30474, 29682, 28949, 28268, 27632, 27038,
    26481, 25956, 25462, 24994, 24552, 24132, 23733, 23354,
    22817, 22155, 21548, 20988, 20470, 19988, 19539, 19119,
    18725, 18354, 18004, 17674, 17361, 17064, 16782, 16514};

// -----------------------------------------------------------------------------
// Sweep control
// -----------------------------------------------------------------------------
constexpr int kSweepPositions        = 32;
constexpr int64_t kSweepDwellUnit    = 32;       // D limit per dwell unit
constexpr int64_t kSweepStepLocked   = 1;        // D step with fd_lock
constexpr int64_t kSweepStepUnlocked = 2;        // D step without fd_lock
constexpr int64_t kSweepCountMax     = ((int64_t)1 << 22) - 1;
constexpr uint32_t kSweepDefaultStep  = 2621;    // 0.04 cycles per symbol
constexpr uint32_t kSweepDefaultRange = 10486;   // 0.16 cycles per symbol
constexpr uint32_t kSweepDefaultDwell = 512;     // 8,192 symbols

// -----------------------------------------------------------------------------
// Phase-jump detector
// -----------------------------------------------------------------------------
constexpr int kJumpTaps              = 6;        // stored symbols of x and u, and the window
constexpr int kJumpNarrowShift       = 2;        // pd to x and error to a, b
constexpr int kJumpNarrowWidth       = 12;
constexpr int kJumpEnergyShift       = 4;        // a^2 + b^2 to u
constexpr int kJumpMagShift          = 8;        // M and A averages and fraction
constexpr int64_t kJumpArm           = 1024;
constexpr int64_t kJumpWatch         = 6;
constexpr int64_t kJumpHoldOff       = 16;
constexpr int64_t kJumpFactor[5]     = {28, 36, 36, 29, 29};   // threshold on S in M'/256
constexpr int64_t kJumpFloor         = 256;
constexpr int64_t kJumpTurnFactor    = 2;        // a turn exceeds 2 A'/256
constexpr int64_t kJumpCell          = 1024;     // u of an error of one grid unit
constexpr bool kJumpDirOrder[5]      = {true, false, true, false, false};

// -----------------------------------------------------------------------------
// Carrier loop shifts
// -----------------------------------------------------------------------------
constexpr int kLockKpLess            = 1;        // kp_shift less in LOCKED and WARM
constexpr int kLockKiLess            = 2;        // ki_shift less in LOCKED and WARM
constexpr int kFdKpMore[5]           = {0, 0, 0, 2, 0};     // kp_shift more in CAR_FD
constexpr int kFdKiMore[5]           = {0, 0, 0, 4, 0};     // ki_shift more in CAR_FD

// -----------------------------------------------------------------------------
// Carrier slope and band-edge check
// -----------------------------------------------------------------------------
constexpr int kSlopeShift            = 6;
constexpr int kSlopeWidth            = 24;
constexpr int kSlopeAvgShift         = 10;       // slope averages for the coast
constexpr int kFreqAvgShift          = 10;       // integrator averages for the coast
constexpr int64_t kFreqAgree         = 1 << 19;  // coast on the averages within this of I
constexpr int64_t kSlopeAgree        = 4096;     // coast on the averages within this of S
constexpr int kBandAvgShift          = 8;        // correlation average Q
constexpr int kBandWidth             = 32;
constexpr int kBandTurnShift         = 27;       // I1 to pi I1 in 1/64 turn
constexpr int64_t kBandTan           = 106;      // 256 tan(22.5 degrees)
constexpr int64_t kBandCos[17]       = {256, 255, 251, 245, 237, 226, 213, 198, 181,
                                        162, 142, 121,  98,  74,  50,  25,   0};
constexpr int64_t kBandSin[17]       = {  0,  25,  50,  74,  98, 121, 142, 162, 181,
                                        198, 213, 226, 237, 245, 251, 255, 256};

}  // namespace rules
