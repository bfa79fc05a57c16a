typedef int (*operation_t)(int, int);

volatile int sink;

__attribute__((noinline)) static int add(int a, int b) { return a + b; }
__attribute__((noinline)) static int sub(int a, int b) { return a - b; }
__attribute__((noinline)) static int mix(int a, int b) { return (a << 3) ^ b; }

__attribute__((noinline)) static int leaf(int x)
{
  sink = x;
  return x * 3 + 1;
}

__attribute__((noinline)) static int level3(int x) { return leaf(x) + leaf(x + 1); }
__attribute__((noinline)) static int level2(int x) { return level3(x) - level3(x >> 1); }
__attribute__((noinline)) static int level1(int x) { return level2(x) ^ leaf(x); }

__attribute__((noinline)) static int apply(operation_t f, int a, int b)
{
  int r = f(a, b);

  sink = r;
  return r;
}

static const operation_t operations[3] = {add, sub, mix};

int main(void)
{
  int total = 0;

  for (int i = 0; i < 50; i++) {
    total += level1(i);
    total += apply(operations[i % 3], i, total & 255);
  }
  sink = total;
  return 0;
}
