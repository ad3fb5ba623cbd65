// Timebase to CSR unit.
interface gs_timer_if;
  logic [63:0] mtime;
  logic        timer_irq;  // mtime >= mtimecmp, registered

  modport timebase(output mtime, timer_irq);
  modport csr(input mtime, timer_irq);
endinterface
