// ============================================================================
// tb_upset_pkg.sv : upset sites and the strike request
// ============================================================================

package tb_upset_pkg;

  // --------------------------------------------------------------------------
  // Sites
  // --------------------------------------------------------------------------
  // A site is one injector: a triplicated register, the three chains of a
  // reset synchronizer or one RAM. Copies counts the chains or register
  // copies, depth the words of a RAM.
  typedef enum int {
    SITE_TMR,
    SITE_CHAIN,
    SITE_RAM
  } site_kind_e;

  typedef struct {
    string      path;
    site_kind_e kind;
    int         width;
    int         copies;
    int         depth;
  } site_t;

  site_t sites[$];

  function automatic int register_site(input string path, input site_kind_e kind, input int width,
                                       input int copies, input int depth);
    site_t site;
    site.path   = path;
    site.kind   = kind;
    site.width  = width;
    site.copies = copies;
    site.depth  = depth;
    sites.push_back(site);
    return sites.size() - 1;
  endfunction

  // --------------------------------------------------------------------------
  // Strike request
  // --------------------------------------------------------------------------
  // A RAM strike flips a bit of a word written since the last scrub, chosen
  // by pick, or of any word when none has been written.
  int     strike_site = -1;
  int     strike_copy = 0;
  int     strike_bit  = 0;
  longint strike_pick = 0;

  // filled in by the struck injector
  int     strikes     = 0;
  int     struck_word = -1;
  int     live_words  = 0;

  event   strike;
  event   scrub;  // zero every RAM and forget its written words

endpackage
