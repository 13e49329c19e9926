// Reference model of the reorder buffer, imported into its testbenches
import "DPI-C" function void rob_ref_init(
  input int slot_count,
  input int read_tag_count,
  input int write_tag_count,
  input int slot_reserve,
  input int read_tag_reserve,
  input int write_tag_reserve,
  input int floor,
  input int data_words,
  input int queue_depth,
  input int seed_value
);
import "DPI-C" function void rob_ref_reset();
import "DPI-C" function void rob_ref_set_errors(input int permille);
import "DPI-C" function longint rob_ref_stat(input int which);
import "DPI-C" function int rob_ref_rd_probe(
  input int id,
  input int crit,
  input int first,
  input int last,
  input int decerr,
  input int beats_m1
);
import "DPI-C" function void rob_ref_counts(
  output int free_slots_lo,
  output int free_slots_hi,
  output int free_tags_lo,
  output int free_tags_hi
);
import "DPI-C" function int rob_ref_rd_check(
  input longint cycle,
  input int ready,
  input int id,
  input int crit,
  input int first,
  input int last,
  input int decerr,
  input int beats_m1
);
import "DPI-C" function int rob_ref_rd_grant(
  input longint cycle,
  input int tag,
  input int id,
  input int crit,
  input int first,
  input int last,
  input int decerr,
  input int beats_m1
);
import "DPI-C" function int rob_ref_rd_fast_grant(
  input longint cycle,
  input int tag,
  input int id,
  input int crit,
  input int last,
  input int beats_m1
);
import "DPI-C" function int unsigned rob_ref_data_word(
  input int serial,
  input int beat,
  input int word
);
import "DPI-C" function int rob_ref_data_resp(input int serial, input int beat);
import "DPI-C" function int rob_ref_bresp(input int serial);
import "DPI-C" function int rob_ref_rsp_beat(input longint cycle, input int serial, input int beat);
import "DPI-C" function void rob_ref_r_word(input int index, input int unsigned value);
import "DPI-C" function int rob_ref_r_beat(
  input longint cycle,
  input int id,
  input int resp,
  input int last
);
import "DPI-C" function int rob_ref_wr_probe(input int crit);
import "DPI-C" function int rob_ref_wr_check(
  input longint cycle,
  input int ready,
  input int id,
  input int crit,
  input int decerr
);
import "DPI-C" function int rob_ref_wr_grant(
  input longint cycle,
  input int tag,
  input int id,
  input int crit,
  input int decerr
);
import "DPI-C" function int rob_ref_rsp_write(input longint cycle, input int serial);
import "DPI-C" function int rob_ref_b(input longint cycle, input int id, input int resp);
import "DPI-C" function int rob_ref_reads_pending();
import "DPI-C" function int rob_ref_writes_pending();
import "DPI-C" function int rob_ref_all_arrived();
import "DPI-C" function int rob_ref_finish();
import "DPI-C" function longint rob_ref_grant_checks_dropped();
import "DPI-C" function string rob_ref_message();
