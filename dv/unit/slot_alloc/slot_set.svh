// Set of slot numbers with constant-time insert, remove and random pick.
class slot_set;
  int items[$];
  int where[int];

  function void add(int slot);
    if (where.exists(slot)) return;
    where[slot] = items.size();
    items.push_back(slot);
  endfunction

  function void remove(int slot);
    int index;
    int last;
    if (!where.exists(slot)) return;
    index = where[slot];
    last = items[items.size()-1];
    items[index] = last;
    where[last] = index;
    void'(items.pop_back());
    where.delete(slot);
  endfunction

  function bit has(int slot);
    return where.exists(slot);
  endfunction

  function int size();
    return items.size();
  endfunction

  function int pick();
    return items[$urandom_range(items.size()-1)];
  endfunction

  function void clear();
    items.delete();
    where.delete();
  endfunction
endclass
