// Register file to units: configuration, timing set, commit, status
interface oxl_cfg_if;
  import oxl_pkg::*;

  cfg_t       cfg;
  timing_t    tim;
  cfg_pulse_t pulse;

  // timing commit: request, scheduler quiet, swap
  logic commit_req;
  logic quiet;
  logic tim_swap;

  // refresh mode that each rank has taken
  logic [RANKS-1:0] ref_mode;

  host_status_t    host_st;
  sched_status_t   sched_st;
  refresh_status_t refresh_st;
  scrub_status_t   scrub_st;

  modport regs(output cfg, output tim, output pulse, output commit_req, input quiet,
               output tim_swap, input host_st, input sched_st, input refresh_st, input scrub_st,
               input ref_mode);
  modport host(input cfg, input pulse, output host_st);
  modport map(input cfg);
  modport sched(input cfg, input tim, input pulse, input commit_req, output quiet, output sched_st);
  modport timing(input cfg, input tim, input tim_swap);
  modport refresh(input cfg, input tim, input pulse, input commit_req, output refresh_st,
                  output ref_mode);
  modport ecc(input cfg);
  modport scrub(input cfg, input pulse, output scrub_st);
endinterface
