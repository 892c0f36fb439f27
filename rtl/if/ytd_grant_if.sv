// Admission grants broadcast by the tracker, at most one per cycle.
interface ytd_grant_if;
  import ytd_pkg::*;

  logic valid;
  tag_id_t tag_id;
  desc_t desc;
  frame_seq_t frame_seq;  // sequence number of the tile's frame
  time_t deadline;
  time_t late_time;
  time_t admit_time;

  modport tracker(
      output valid,
      output tag_id,
      output desc,
      output frame_seq,
      output deadline,
      output late_time,
      output admit_time
  );

  modport unit(
      input valid,
      input tag_id,
      input desc,
      input frame_seq,
      input deadline,
      input late_time,
      input admit_time
  );
endinterface
