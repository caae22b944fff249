// esk_file_set: one open set of an interrupt file in an open order (esk_file_orders): the
// identities it sets (the scoreboard makes one per identity).
class esk_file_set;
  int unsigned ids[$];  // identities set
  bit done;  // its B arrived (or its bound passed) while an access was open
endclass
