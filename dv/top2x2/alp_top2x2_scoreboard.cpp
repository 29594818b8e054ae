#include <cstdio>

#include "alp_scoreboard.h"
#include "alp_top2x2_tb.h"

namespace mesh {

void scoreboard_attach(Tb &tb) {
  alp::scoreboard::set_error_sink([&tb](const std::string &text) { tb.error("scoreboard %s", text.c_str()); });
}

void scoreboard_finish(Tb &tb) {
  unsigned attached = alp::scoreboard::instances();
  if (attached != kClusters) tb.error("scoreboard: %u cluster monitors attached, expected %u", attached, kClusters);
  for (unsigned i = 0; i < attached; i++) {
    alp::scoreboard::finish(i);
    printf("%s\n", alp::scoreboard::summary(i).c_str());
  }
}

}  // namespace mesh
