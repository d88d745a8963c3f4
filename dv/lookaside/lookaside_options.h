#pragma once

#include <string>
#include <vector>

#include "options.h"

namespace lookaside {

enum class BusError { kNone, kColumns, kSamples, kWrite, kDescriptor, kStatus };
enum class BadDescriptor {
  kField,
  kAlign,
  kDownlink,
  kStatusAlign,  // STATUS_ADDR off its 64-byte line
  kStatusField   // the same, with a field check failing as well
};
enum class ResetPoint { kNone, kDescriptor, kColumns, kSamples, kLlr, kStatus, kAbort, kDrain };
enum class Collide { kNone, kStatus, kCounter };
enum class RingRefusal {
  kNone,
  kTailSize,     // tail at and above the size
  kTailBack,     // tail moved back into the descriptors in flight
  kSizeEnabled,  // size and base written while enabled
  kSizeBusy,     // size written while disabled with descriptors in flight
  kSizeSmall,    // size of 0 and 1
  kStrobe,       // size and tail written without both low byte strobes
  kEnableSmall,  // ENABLE set with a size of 0
  kBaseLow       // base written with bits 5:0 set, which read as zero
};
enum class Restart {
  kNone,
  kPlain,     // ENABLE cleared in mid-traffic, RESTART once idle
  kResize,    // as plain, then the ring moves and shrinks
  kBusy,      // RESTART refused while enabled, while setting ENABLE and through the drain first
  kBusError   // ENABLE cleared after a bus error has aborted a job
};

struct Options {
  top::Options stimulus;  // operating point, seed, --backpressure as AXI stall percent
  int ring = 16;          // descriptors
  int jobs = 8;           // descriptors per batch of the run, bad ones included
  int mem_latency = 20;   // cycles from AR to the first R beat
  BusError bus_error = BusError::kNone;
  bool bus_error_given = false;
  int error_response = 0;  // response of the injected error, 0 draws it from the seed
  int bus_errors = 0;  // errors drawn over the last batch, 0 for the one fixed error
  std::vector<BadDescriptor> bad;
  int batch = 0;   // descriptors per tail write, 0 for as many as fit
  int starve = 0;  // idle cycles with the ring empty before each refill
  bool near_4k = false;
  int min_in_flight = 0;  // DMA_RD_HWM must reach it
  ResetPoint reset_at = ResetPoint::kNone;  // phase of a drawn job of the first batch
  bool irq_bus_error = false;  // IRQ_ENABLE holds BUS_ERROR only, cleared after each rise
  bool status_error_after_abort = false;  // aborted jobs also take an error on their status write
  Collide collide = Collide::kNone;  // APB clear timed one or two cycles after each error response
  int disable_mid = 0;     // times RING_CTRL.ENABLE is cleared in mid-traffic and set again
  bool doorbell_full = false;  // RING_TAIL rewritten with its own value while the ring is full
  RingRefusal ring_refusal = RingRefusal::kNone;  // ring register writes that break the ring rules
  Restart restart = Restart::kNone;  // ring taken down between two batches instead of a reset
  int restart_ring = 0;  // ring size after a resizing restart
};

Options parse_options(int argc, char** argv);

const char* bus_error_name(BusError error);
const char* bad_descriptor_name(BadDescriptor bad);
const char* reset_point_name(ResetPoint point);
const char* collide_name(Collide collide);
const char* ring_refusal_name(RingRefusal refusal);
const char* restart_name(Restart restart);

}  // namespace lookaside
