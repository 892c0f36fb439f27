// Event kinds of the tag state port.
package ytd_tile_tracker_state_pkg;

  typedef enum logic [3:0] {
    EVENT_COMMIT,
    EVENT_DROP,
    EVENT_GRANT,
    EVENT_CHECK,
    EVENT_END,
    EVENT_FLUSH,
    EVENT_ADMIT_END,
    EVENT_SENT,
    EVENT_DISCARD,
    EVENT_TIMEOUT
  } event_e;

endpackage
