// esk_file_set: one open set of an interrupt file in an open order (esk_file_orders): the
// identities of one aperture beat or one message of the APLIC.
class esk_file_set;
  int unsigned ids[$];  // identities set (one or two per beat)
  bit done;  // its B arrived (or its bound passed) while an access was open
endclass
