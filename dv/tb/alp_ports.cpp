#include "alp_tb.h"

namespace alp {

void Neighbors::configure(uint32_t up_mask) {
  for (int dir = 0; dir < 4; dir++) mode[dir] = ((up_mask >> dir) & 1) ? Mode::kUpNoCredit : Mode::kDown;
}

void Neighbors::drive() {
  Valp_cluster *d = tb_.dut;
  d->i_mesh_credit = 0;
  d->i_mesh_valid = 0;
  for (auto &word : d->i_mesh_flit.m_storage) word = 0;
  uint32_t up = 0;
  for (int dir = 0; dir < 4; dir++)
    if (mode[dir] == Mode::kUpNoCredit) up |= 1u << dir;
  d->i_mesh_link_up = up;
  d->i_bar_up = 0;
  d->i_bar_down = 0;
  d->i_bar_link_up = 0;
}

// synchronous resets take effect at the first edge, so the rules are checked
// from the second cycle of a reset on. In a fabric reset the master port's
// BREADY and RREADY are free, as AXI asks only for VALID low in reset. The
// barrier tree runs on the fabric reset and keeps forwarding through a cluster
// reset, so its link-up is checked only in a fabric reset.
void Neighbors::check() {
  Valp_cluster *d = tb_.dut;
  for (int dir = 0; dir < 4; dir++) {
    bool valid = (d->o_mesh_valid >> dir) & 1;
    if (!valid) continue;
    flits_seen++;
    if (mode[dir] == Mode::kDown) tb_.error("mesh: flit sent on direction %d whose link is down", dir);
  }
  if (!tb_.rst_n && tb_.rst_cycles >= 2) {
    if (d->o_mesh_valid) tb_.error("reset: mesh flit sent while the cluster is in reset");
    if (d->o_mesh_link_up) tb_.error("reset: mesh link up while the cluster is in reset");
    if (d->o_mesh_credit) tb_.error("reset: mesh credits returned while the cluster is in reset");
    if (d->o_irq) tb_.error("reset: interrupt raised while the cluster is in reset");
    if (d->o_lite_awready || d->o_lite_wready || d->o_lite_arready)
      tb_.error("reset: AXI4-Lite ready while the cluster is in reset");
  }
  if (!tb_.axi_rst_n && tb_.axi_rst_cycles >= 2) {
    struct {
      const char *name;
      unsigned active;
    } outputs[] = {{"o_lite_awready", d->o_lite_awready}, {"o_lite_wready", d->o_lite_wready},
                   {"o_lite_arready", d->o_lite_arready}, {"o_lite_bvalid", d->o_lite_bvalid},
                   {"o_lite_rvalid", d->o_lite_rvalid},   {"o_axi_awvalid", d->o_axi_awvalid},
                   {"o_axi_wvalid", d->o_axi_wvalid},     {"o_axi_arvalid", d->o_axi_arvalid}};
    for (auto &o : outputs)
      if (o.active) tb_.error("reset: %s asserted while the fabric is in reset", o.name);
    if (d->o_bar_link_up) tb_.error("reset: barrier link up while the fabric is in reset");
  }
  if (tb_.rst_n && tb_.axi_rst_n && d->o_irq) tb_.error("irq: o_irq raised with no interrupt enabled");
}

}  // namespace alp
