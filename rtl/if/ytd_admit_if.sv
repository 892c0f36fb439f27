// One ingress port's admission request to the tracker, and its tag release.
interface ytd_admit_if;
  import ytd_pkg::*;

  // REQUEST, held until the response
  logic req_valid;
  desc_t req_desc;

  // RESPONSE, one cycle
  logic resp_valid;
  admit_status_e resp_status;
  tag_id_t resp_tag_id;

  // END OF AN ADMITTED TAG THAT NEVER REACHED ITS READY LIST
  logic end_valid;
  logic end_ready;
  tag_t end_tag;

  modport port(
      output req_valid,
      output req_desc,
      input resp_valid,
      input resp_status,
      input resp_tag_id,
      output end_valid,
      input end_ready,
      output end_tag
  );

  modport tracker(
      input req_valid,
      input req_desc,
      output resp_valid,
      output resp_status,
      output resp_tag_id,
      input end_valid,
      output end_ready,
      input end_tag
  );
endinterface
