// Pause-storm watchdog: settings in, storm state out
interface ltm_wd_if;
  import ltm_pkg::*;

  // Live settings, cycles; a timeout of 0 turns the watchdog off
  logic [  WD_TIME_W-1:0] timeout;
  logic [  WD_TIME_W-1:0] restore;
  logic                   commit;

  // Queue whose lossless class is in a pause storm on its port
  logic [NUM_QUEUES-1:0]  storm;
  // A class of a port entered a storm, one-cycle pulse
  logic                   storm_event;

  modport csr(output timeout, output restore, output commit, input storm, input storm_event);

  modport wd(input timeout, input restore, input commit, output storm, output storm_event);

  modport adm(input storm);

  modport deq(input storm);
endinterface
