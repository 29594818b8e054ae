#include <cstdio>
#include <sstream>

#include "alp_model_types.h"

namespace alp {

const char *op_name(Op op) {
  switch (op) {
    case Op::kLoad: return "load";
    case Op::kStore: return "store";
    case Op::kLr: return "lr";
    case Op::kSc: return "sc";
    case Op::kAmo: return "amo";
    case Op::kCboClean: return "cbo.clean";
    case Op::kCboFlush: return "cbo.flush";
    case Op::kCboInval: return "cbo.inval";
  }
  return "?";
}

const char *amo_name(Amo amo) {
  static const char *const kNames[] = {"swap", "add", "xor", "and", "or",
                                       "min",  "max", "minu", "maxu"};
  unsigned index = static_cast<unsigned>(amo);
  return index < 9 ? kNames[index] : "?";
}

namespace {

const char *space_name(Space space) {
  switch (space) {
    case Space::kMem: return "mem";
    case Space::kScratch: return "scratch";
    case Space::kSliceReg: return "reg";
    case Space::kCtrl: return "ctrl";
    case Space::kRemote: return "remote";
  }
  return "?";
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string source(const Source &src) {
  if (!src.mesh) {
    return "t" + std::to_string(src.id);
  }
  return "mesh" + std::to_string(src.cluster) + "." + std::to_string(src.id);
}

}  // namespace

std::string to_string(const Request &req) {
  std::ostringstream out;
  out << op_name(req.op);
  if (req.op == Op::kAmo) {
    out << "." << amo_name(req.amo);
  }
  out << " size=" << (1u << req.size) << " " << space_name(req.space) << " addr=" << hex(req.addr);
  if (req.op == Op::kStore || req.op == Op::kSc || req.op == Op::kAmo) {
    out << " wdata=" << hex(req.wdata);
    if (req.wpoison) {
      out << " wpoison";
    }
  }
  out << " src=" << source(req.src) << " slot=" << unsigned{req.slot}
      << " gen=" << unsigned{req.gen} << " epoch=" << unsigned{req.epoch};
  return out.str();
}

std::string to_string(const Response &rsp) {
  std::ostringstream out;
  out << "dst=" << source(rsp.dst) << " ack=" << rsp.ack << " slot=" << unsigned{rsp.slot}
      << " gen=" << unsigned{rsp.gen} << " epoch=" << unsigned{rsp.epoch}
      << " data=" << hex(rsp.data) << " poison=" << rsp.poison << " err=" << rsp.err << " missed=" << rsp.missed;
  return out.str();
}

bool Expect::matches(const Response &rsp, const Request &req, std::string *why) const {
  auto fail = [&](const std::string &text) {
    if (why != nullptr) {
      *why = text;
    }
    return false;
  };
  if (!(rsp.dst == req.src) || rsp.slot != req.slot || rsp.gen != req.gen ||
      rsp.epoch != req.epoch) {
    return fail("routing fields differ from the request");
  }
  if (rsp.ack != ack) {
    return fail(std::string("ack should be ") + (ack ? "1" : "0"));
  }
  if (!checked) {
    return true;
  }
  for (const Outcome &o : outcomes) {
    if (o.check_err && rsp.err != o.err) {
      continue;
    }
    if (ack) {
      return true;
    }
    if (o.check_poison && rsp.poison != o.poison) {
      continue;
    }
    if (o.poison || !o.check_data || rsp.data == o.data) {
      return true;
    }
  }
  return fail("expected " + describe());
}

std::string Expect::describe() const {
  if (!checked) {
    return "(unchecked)";
  }
  std::ostringstream out;
  out << (ack ? "ack" : "data") << " one of {";
  bool first = true;
  for (const Outcome &o : outcomes) {
    out << (first ? "" : ", ");
    first = false;
    if (o.poison) {
      out << "poison";
    } else if (!o.check_poison) {
      out << "any";
    } else if (!ack && o.check_data) {
      out << hex(o.data);
    } else if (!ack) {
      out << "any";
    }
    if (o.check_err) {
      out << (o.err ? " err" : (ack ? "ok" : ""));
    }
  }
  out << "}";
  return out.str();
}

}  // namespace alp
