#include "lookaside_options.h"

#include <cstdio>
#include <cstdlib>

#include "axi_memory.h"

namespace lookaside {

namespace {

[[noreturn]] void usage(const std::string& message) {
  std::fprintf(stderr, "pra_sim: %s\n", message.c_str());
  std::fprintf(stderr,
               "usage: pra_sim --variant lookaside [--ring N] [--jobs N] [--backpressure P] [--mem-latency N]\n"
               "               [--bus-error columns|samples|write|descriptor|status|none] [--bus-errors N]\n"
               "               [--error-response slverr|decerr]\n"
               "               [--bad-descriptor field|align|downlink|status-align|status-field]\n"
               "               [--batch N] [--starve N] [--near-4k] [--min-in-flight N] [--reset-mid]\n"
               "               [--reset-at descriptor|columns|samples|llr|status|abort|drain] [--irq-bus-error]\n"
               "               [--first-write irq-enable|ring-base|ring-restart] [--status-error-after-abort]\n"
               "               [--register-map FILE] [--collide status|counter] [--disable-mid N]\n"
               "               [--doorbell-full]\n"
               "               [--ring-refusal tail-size|tail-back|size-enabled|size-busy|size-small|strobe|\n"
               "                               enable-small|base-low]\n"
               "               [--restart plain|resize|busy|bus-error] [--restart-ring N]\n"
               "               [--rx N] [--layers N] [--qam q0,q1,..] [--k K] [--segments L] [--alpha A]\n"
               "               [--esn0 dB] [--group G] [--seed S] [--mmse] [--fill clamped|worst] [--gain G]\n"
               "               [--watchdog N] [--max-cycles-per-vector C]\n");
  std::exit(2);
}

}  // namespace

const char* bus_error_name(BusError error) {
  switch (error) {
    case BusError::kNone: return "none";
    case BusError::kColumns: return "R in the channel columns";
    case BusError::kSamples: return "R in the samples";
    case BusError::kWrite: return "B of an LLR write";
    case BusError::kDescriptor: return "R of the descriptor";
    case BusError::kStatus: return "B of the status write";
  }
  return "?";
}

const char* bad_descriptor_name(BadDescriptor bad) {
  switch (bad) {
    case BadDescriptor::kField: return "field";
    case BadDescriptor::kAlign: return "alignment";
    case BadDescriptor::kDownlink: return "downlink";
    case BadDescriptor::kStatusAlign: return "STATUS_ADDR alignment";
    case BadDescriptor::kStatusField: return "field and STATUS_ADDR alignment";
  }
  return "?";
}

const char* reset_point_name(ResetPoint point) {
  switch (point) {
    case ResetPoint::kNone: return "none";
    case ResetPoint::kDescriptor: return "descriptor read";
    case ResetPoint::kColumns: return "channel read";
    case ResetPoint::kSamples: return "sample read";
    case ResetPoint::kLlr: return "LLR writes";
    case ResetPoint::kStatus: return "status write";
    case ResetPoint::kAbort: return "abort after a read error";
    case ResetPoint::kDrain: return "drain after ENABLE was cleared";
  }
  return "?";
}

const char* collide_name(Collide collide) {
  switch (collide) {
    case Collide::kNone: return "none";
    case Collide::kStatus: return "STATUS.BUS_ERROR cleared";
    case Collide::kCounter: return "CNT_BUS_ERROR cleared";
  }
  return "?";
}

namespace {

struct RefusalName {
  RingRefusal refusal;
  const char* flag;
  const char* text;
};

constexpr RefusalName kRefusalNames[] = {
    {RingRefusal::kNone, "none", "none"},
    {RingRefusal::kTailSize, "tail-size", "tail at and above the size"},
    {RingRefusal::kTailBack, "tail-back", "tail moved back"},
    {RingRefusal::kSizeEnabled, "size-enabled", "size and base written while enabled"},
    {RingRefusal::kSizeBusy, "size-busy", "size written with descriptors in flight"},
    {RingRefusal::kSizeSmall, "size-small", "size of 0 and 1"},
    {RingRefusal::kStrobe, "strobe", "size and tail written by byte"},
    {RingRefusal::kEnableSmall, "enable-small", "ENABLE with a size of 0"},
    {RingRefusal::kBaseLow, "base-low", "base with bits 5:0 set"},
};

}  // namespace

const char* ring_refusal_name(RingRefusal refusal) {
  for (const RefusalName& name : kRefusalNames) {
    if (name.refusal == refusal) return name.text;
  }
  return "?";
}

const char* restart_name(Restart restart) {
  switch (restart) {
    case Restart::kNone: return "none";
    case Restart::kPlain: return "after a drain";
    case Restart::kResize: return "after a drain, with the ring moved and resized";
    case Restart::kBusy: return "refused while enabled and through the drain, then taken";
    case Restart::kBusError: return "after a bus error abort";
  }
  return "?";
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int index = 1; index < argc; ++index) {
    const std::string flag = argv[index];
    if (flag.rfind("+", 0) == 0) continue;  // Verilator plusargs
    auto value = [&]() -> std::string {
      if (index + 1 >= argc) usage("missing value for " + flag);
      return argv[++index];
    };
    if (flag == "--ring") {
      options.ring = std::atoi(value().c_str());
    } else if (flag == "--jobs") {
      options.jobs = std::atoi(value().c_str());
    } else if (flag == "--mem-latency") {
      options.mem_latency = std::atoi(value().c_str());
    } else if (flag == "--error-response") {
      const std::string kind = value();
      if (kind == "slverr") {
        options.error_response = kSlvErr;
      } else if (kind == "decerr") {
        options.error_response = kDecErr;
      } else {
        usage("--error-response takes slverr or decerr");
      }
    } else if (flag == "--bus-error") {
      const std::string kind = value();
      options.bus_error_given = true;
      if (kind == "columns") {
        options.bus_error = BusError::kColumns;
      } else if (kind == "samples") {
        options.bus_error = BusError::kSamples;
      } else if (kind == "write") {
        options.bus_error = BusError::kWrite;
      } else if (kind == "descriptor") {
        options.bus_error = BusError::kDescriptor;
      } else if (kind == "status") {
        options.bus_error = BusError::kStatus;
      } else if (kind == "none") {
        options.bus_error = BusError::kNone;
      } else {
        usage("--bus-error takes columns, samples, write, descriptor, status or none");
      }
    } else if (flag == "--bus-errors") {
      options.bus_errors = std::atoi(value().c_str());
    } else if (flag == "--bad-descriptor") {
      const std::string kind = value();
      if (kind == "field") {
        options.bad.push_back(BadDescriptor::kField);
      } else if (kind == "align") {
        options.bad.push_back(BadDescriptor::kAlign);
      } else if (kind == "downlink") {
        options.bad.push_back(BadDescriptor::kDownlink);
      } else if (kind == "status-align") {
        options.bad.push_back(BadDescriptor::kStatusAlign);
      } else if (kind == "status-field") {
        options.bad.push_back(BadDescriptor::kStatusField);
      } else {
        usage("--bad-descriptor takes field, align, downlink, status-align or status-field");
      }
    } else if (flag == "--batch") {
      options.batch = std::atoi(value().c_str());
    } else if (flag == "--starve") {
      options.starve = std::atoi(value().c_str());
    } else if (flag == "--near-4k") {
      options.near_4k = true;
    } else if (flag == "--min-in-flight") {
      options.min_in_flight = std::atoi(value().c_str());
    } else if (flag == "--reset-at") {
      const std::string point = value();
      if (point == "descriptor") {
        options.reset_at = ResetPoint::kDescriptor;
      } else if (point == "columns") {
        options.reset_at = ResetPoint::kColumns;
      } else if (point == "samples") {
        options.reset_at = ResetPoint::kSamples;
      } else if (point == "llr") {
        options.reset_at = ResetPoint::kLlr;
      } else if (point == "status") {
        options.reset_at = ResetPoint::kStatus;
      } else if (point == "abort") {
        options.reset_at = ResetPoint::kAbort;
      } else if (point == "drain") {
        options.reset_at = ResetPoint::kDrain;
      } else {
        usage("--reset-at takes descriptor, columns, samples, llr, status, abort or drain");
      }
      options.stimulus.reset_mid = true;
    } else if (flag == "--irq-bus-error") {
      options.irq_bus_error = true;
    } else if (flag == "--status-error-after-abort") {
      options.status_error_after_abort = true;
    } else if (flag == "--collide") {
      const std::string target = value();
      if (target == "status") {
        options.collide = Collide::kStatus;
      } else if (target == "counter") {
        options.collide = Collide::kCounter;
      } else {
        usage("--collide takes status or counter");
      }
    } else if (flag == "--disable-mid") {
      options.disable_mid = std::atoi(value().c_str());
    } else if (flag == "--doorbell-full") {
      options.doorbell_full = true;
    } else if (flag == "--ring-refusal") {
      const std::string kind = value();
      bool known = false;
      for (const RefusalName& name : kRefusalNames) {
        if (kind != name.flag) continue;
        options.ring_refusal = name.refusal;
        known = true;
      }
      if (!known) {
        usage("--ring-refusal takes tail-size, tail-back, size-enabled, size-busy, size-small, strobe, enable-small "
              "or base-low");
      }
    } else if (flag == "--restart") {
      const std::string kind = value();
      if (kind == "plain") {
        options.restart = Restart::kPlain;
      } else if (kind == "resize") {
        options.restart = Restart::kResize;
      } else if (kind == "busy") {
        options.restart = Restart::kBusy;
      } else if (kind == "bus-error") {
        options.restart = Restart::kBusError;
      } else {
        usage("--restart takes plain, resize, busy or bus-error");
      }
      options.stimulus.two_batches = true;
    } else if (flag == "--restart-ring") {
      options.restart_ring = std::atoi(value().c_str());
    } else if (flag == "--vectors") {
      usage("--vectors follows from --jobs and --group in the lookaside build");
    } else if (!top::parse_flag(options.stimulus, flag, value)) {
      usage("unknown option " + flag);
    }
  }

  if (options.stimulus.variant != "lookaside") usage("this binary runs --variant lookaside only");
  if (!options.stimulus.scenarios.empty() || options.stimulus.slow_group || !options.stimulus.dump.empty()) {
    usage("framing cases, slow groups and the context dump belong to the inline build");
  }
  if (options.ring < 2 || options.ring > 65535) usage("--ring must be 2 to 65535");
  if (options.mem_latency < 1 || options.mem_latency > 5000) usage("--mem-latency must be 1 to 5000");
  if (options.batch < 0 || options.starve < 0) usage("--batch and --starve must not be negative");
  if (options.collide != Collide::kNone && !options.irq_bus_error) usage("--collide needs --irq-bus-error");
  if (options.disable_mid < 0) usage("--disable-mid must not be negative");
  if ((options.disable_mid > 0 || options.doorbell_full) && (options.starve > 0 || options.stimulus.reset_mid)) {
    usage("--disable-mid and --doorbell-full exclude --starve and resets");
  }
  if (options.ring_refusal != RingRefusal::kNone && (options.ring < 4 || options.batch == 1)) {
    usage("--ring-refusal needs a ring of at least 4 and batches of at least 2");
  }
  // A bus error restart takes the ring down on its own error, so it can run one job at a time
  const bool takedown = options.restart != Restart::kNone || options.reset_at == ResetPoint::kDrain;
  const bool starve = options.starve > 0 && options.restart != Restart::kBusError;
  if (takedown && (options.disable_mid > 0 || options.doorbell_full || starve ||
                   options.ring_refusal != RingRefusal::kNone || options.ring < 4)) {
    usage("--restart and --reset-at drain need a ring of at least 4 and exclude --disable-mid, --doorbell-full, "
          "--starve (except --restart bus-error) and --ring-refusal");
  }
  if (options.restart != Restart::kNone && options.stimulus.reset_mid) usage("--restart excludes resets");
  if ((options.restart == Restart::kResize) != (options.restart_ring != 0)) {
    usage("--restart resize needs --restart-ring, and only it takes one");
  }
  if (options.restart_ring != 0 && (options.restart_ring < 2 || options.restart_ring > 65535)) {
    usage("--restart-ring must be 2 to 65535");
  }
  if (options.restart == Restart::kBusError && (options.bus_errors > 0 || !options.bus_error_given ||
                                                options.bus_error == BusError::kNone)) {
    usage("--restart bus-error needs one named --bus-error");
  }

  // One bus error per run unless told otherwise, its kind drawn from the seed.
  // With --bus-errors the bench draws a kind per error unless one is named.
  if (options.bus_errors < 0) usage("--bus-errors must not be negative");
  if (options.bus_errors > 0 && options.bus_error_given && options.bus_error == BusError::kNone) {
    usage("--bus-errors needs a kind other than none");
  }
  if (!options.bus_error_given && options.bus_errors == 0) {
    options.bus_error = static_cast<BusError>(1 + options.stimulus.seed % 3);
  }
  const int good = options.jobs - static_cast<int>(options.bad.size());
  const int needed = options.bus_errors > 0 ? options.bus_errors + 1 : options.bus_error == BusError::kNone ? 1 : 2;
  if (good < needed) usage("--jobs leaves too few good descriptors");
  options.stimulus.vectors = static_cast<long>(good) * options.stimulus.group;
  top::check_options(options.stimulus);
  return options;
}

}  // namespace lookaside
