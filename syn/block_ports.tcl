# the block's own core-domain ports, by the unit that holds them
proc is_block_port { design port } {
  switch -- $design {
    hwk_regs_top {
      return [expr {[string match s_axil_* $port] || $port eq "irq_o"}]
    }
    hwk_dma_top {
      return [string match m_axi_* $port]
    }
    default {
      return 0
    }
  }
}
